// Hit return and candidate sink
module bhr_hit_sink
  import bhr_pkg::*;
  import bhr_model_pkg::*;
  import bhr_bfm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 hit_valid,
    output logic                 hit_ready,
    input  logic [    HIT_W-1:0] hit_data,
    input  logic                 cand_valid,
    output logic                 cand_ready,
    input  logic [   CAND_W-1:0] cand_data,
    output logic                 verdict_valid,
    input  logic                 verdict_ready,
    output logic [VERDICT_W-1:0] verdict_data
);

  typedef struct {
    verdict_t verdict;
    logic [CTX_W-1:0] ctx;
    longint due;
  } pending_verdict_t;

  // Settings
  bhr_verdict_policy policy = new();
  int unsigned hit_ready_percent = 100;
  int unsigned cand_ready_percent = 100;
  int unsigned verdict_delay_min = 1;
  int unsigned verdict_delay_max = 40;
  logic [NUM_CTX-1:0] hold_verdicts;
  int unsigned hold_release[NUM_CTX];
  logic ready_in_reset = 1'b0;
  logic verdict_in_reset = 1'b0;
  ready_pattern_e hit_pattern = READY_RANDOM;
  ready_pattern_e cand_pattern = READY_RANDOM;
  int unsigned low_stretch = 300;
  int unsigned high_stretch = 4;
  int unsigned kind3_percent = 0;

  // State
  longint cycle;
  taken_hit_t hits[$];
  taken_cand_t cands[$];
  pending_verdict_t verdicts[$];
  longint hit_count;
  longint cand_count;
  longint verdict_count;
  int unsigned violations;
  logic [CTX_W-1:0] verdict_ctx;

  // Previous cycle of the outputs held by the block
  logic hit_held;
  logic cand_held;
  logic [HIT_W-1:0] hit_last;
  logic [CAND_W-1:0] cand_last;

  // Position of each port in its long-low period, and the pattern of the cycle before
  int unsigned hit_stretch_count;
  int unsigned cand_stretch_count;
  ready_pattern_e hit_pattern_last = READY_RANDOM;
  ready_pattern_e cand_pattern_last = READY_RANDOM;

  initial begin
    cycle = 0;
    hold_verdicts = '0;
    foreach (hold_release[c]) hold_release[c] = 0;
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // Ready for the next cycle. AFTER_NEW raises ready only in the cycle after a new result or
  // candidate first appears, so every one waits exactly one cycle, and held is the port's own
  // valid and not ready of the cycle before. An item held when the pattern begins counts as new
  // in its first cycle, or it would never be taken.
  function automatic logic next_ready(ready_pattern_e pattern, int unsigned percent, logic ready,
                                      logic valid, logic held, int unsigned count, logic begun);
    case (pattern)
      READY_LOW: return 1'b0;
      READY_LONG_LOW: return (count % (low_stretch + high_stretch)) >= low_stretch;
      READY_ALTERNATE: return !ready;
      READY_AFTER_NEW: return valid && (!held || begun);
      READY_HIGH: return 1'b1;
      default: return chance(percent);
    endcase
  endfunction

  // Verdict that is not tied to a candidate, for the discard rule
  function automatic void send_stray_verdict(logic [SLOT_W-1:0] slot, verdict_kind_e kind);
    pending_verdict_t entry;
    entry.verdict = '0;
    entry.verdict.slot = slot;
    entry.verdict.kind = kind;
    entry.ctx = '0;
    entry.due = cycle;
    verdicts.push_back(entry);
  endfunction

  // A held context's verdicts may still go, one per count of hold_release
  function automatic int pick_verdict();
    int candidates[$];
    foreach (verdicts[i]) begin
      if ((verdicts[i].due <= cycle) &&
          (!hold_verdicts[verdicts[i].ctx] || (hold_release[verdicts[i].ctx] != 0))) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  always @(posedge clk) begin
    int index;
    pending_verdict_t entry;
    taken_hit_t taken;
    taken_cand_t taken_cand;

    cycle <= cycle + 1;
    hit_pattern_last <= hit_pattern;
    cand_pattern_last <= cand_pattern;
    if (!rst_n) begin
      // readies and a stray verdict may be held through reset, to show that nothing is taken
      verdicts.delete();
      hit_ready <= ready_in_reset;
      cand_ready <= ready_in_reset;
      verdict_valid <= verdict_in_reset;
      verdict_data <= '0;
      hit_held <= 1'b0;
      cand_held <= 1'b0;
      hit_stretch_count <= 0;
      cand_stretch_count <= 0;
    end else begin
      // a presented result or candidate stays unchanged until taken
      if (hit_held && (!hit_valid || (hit_data != hit_last))) begin
        violations++;
        $error("hit sink: result changed or dropped before hit_ready (was %h)", hit_last);
      end
      if (cand_held && (!cand_valid || (cand_data != cand_last))) begin
        violations++;
        $error("hit sink: candidate changed or dropped before cand_ready (was %h)", cand_last);
      end
      hit_held  <= hit_valid && !hit_ready;
      cand_held <= cand_valid && !cand_ready;
      hit_last  <= hit_data;
      cand_last <= cand_data;

      // results
      if (hit_valid && hit_ready) begin
        taken.hit   = hit_t'(hit_data);
        taken.cycle = cycle;
        hits.push_back(taken);
        hit_count++;
      end

      // candidates and the verdicts they earn
      if (cand_valid && cand_ready) begin
        taken_cand.cand  = cand_t'(cand_data);
        taken_cand.cycle = cycle;
        cands.push_back(taken_cand);
        entry.verdict = policy.answer(taken_cand.cand);
        // draw only when asked, so that the other runs keep their random sequence
        if (kind3_percent != 0) begin
          if ((entry.verdict.kind == VERDICT_IGNORE) && chance(kind3_percent)) begin
            entry.verdict.kind = verdict_kind_e'(2'd3);
          end
        end
        entry.ctx = taken_cand.cand.ctx;
        entry.due = cycle + longint'($urandom_range(verdict_delay_max, verdict_delay_min));
        verdicts.push_back(entry);
        cand_count++;
      end

      // verdicts in any order
      if (!verdict_valid || verdict_ready) begin
        if (verdict_valid) verdict_count++;
        verdict_valid <= 1'b0;
        index = pick_verdict();
        if (index >= 0) begin
          verdict_valid <= 1'b1;
          verdict_data  <= verdicts[index].verdict;
          verdict_ctx   <= verdicts[index].ctx;
          if (hold_verdicts[verdicts[index].ctx]) hold_release[verdicts[index].ctx]--;
          verdicts.delete(index);
        end
      end

      hit_ready <= next_ready(
          hit_pattern,
          hit_ready_percent,
          hit_ready,
          hit_valid,
          hit_held,
          hit_stretch_count,
          hit_pattern != hit_pattern_last
      );
      cand_ready <= next_ready(
          cand_pattern,
          cand_ready_percent,
          cand_ready,
          cand_valid,
          cand_held,
          cand_stretch_count,
          cand_pattern != cand_pattern_last
      );
      hit_stretch_count <= (hit_pattern == READY_LONG_LOW) ? hit_stretch_count + 1 : 0;
      cand_stretch_count <= (cand_pattern == READY_LONG_LOW) ? cand_stretch_count + 1 : 0;
    end
  end

endmodule
