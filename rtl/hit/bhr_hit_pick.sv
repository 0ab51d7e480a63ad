// Two-level round-robin slot picker
module bhr_hit_pick #(
    parameter  int N          = 256,
    parameter  int GROUP_SIZE = 16,
    localparam int GROUPS     = N / GROUP_SIZE,
    localparam int INDEX_W    = $clog2(N),
    localparam int MEMBER_W   = $clog2(GROUP_SIZE),
    localparam int GROUP_W    = $clog2(GROUPS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic               valid,
    output logic [INDEX_W-1:0] index
);

  logic [    GROUPS-1:0]                 group_request;
  logic [    GROUPS-1:0]                 group_grant;
  logic [    GROUPS-1:0][GROUP_SIZE-1:0] member_grant;
  logic [GROUP_SIZE-1:0]                 chosen_member;
  logic [   GROUP_W-1:0]                 group_index;
  logic [  MEMBER_W-1:0]                 member_index;

  // Pick a group, and in every group a member, each round robin
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign group_request[group] = |request[group*GROUP_SIZE+:GROUP_SIZE];

    bhr_rr_arb #(
        .N(GROUP_SIZE)
    ) u_member_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request[group*GROUP_SIZE+:GROUP_SIZE]),
        .advance(advance && group_grant[group]),
        .grant  (member_grant[group])
    );
  end

  bhr_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_request),
      .advance(advance),
      .grant  (group_grant)
  );

  // Encode the winner
  always_comb begin
    chosen_member = '0;
    group_index   = '0;
    member_index  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      chosen_member = chosen_member | (group_grant[group] ? member_grant[group] : '0);
      group_index   = group_index | (group_grant[group] ? GROUP_W'(group) : '0);
    end
    for (int member = 0; member < GROUP_SIZE; member++) begin
      member_index = member_index | (chosen_member[member] ? MEMBER_W'(member) : '0);
    end
  end

  assign valid = |group_request;
  assign index = {group_index, member_index};

endmodule
