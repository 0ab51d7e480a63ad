#!/usr/bin/env python3
"""Writes asap7_macros.sv, the simulation shells of the ASAP7 macros that the RAM wrappers use."""

import math
from pathlib import Path

# Name, width and depth of each macro, as its LEF gives them
ONE_PORT = [
    ("fakeram7_256x256", 256, 256),
    ("fakeram7_64x256", 256, 64),
    ("fakeram_256x128", 128, 256),
    ("fakeram_256x64", 64, 256),
    ("fakeram7_128x64", 64, 128),
    ("fakeram7_2048x39", 39, 2048),
    ("fakeram7_256x34", 34, 256),
    ("fakeram7_256x32", 32, 256),
    ("fakeram_512x8", 8, 512),
    ("fakeram_32x46", 46, 32),
    ("fakeram7_64x28", 28, 64),
    ("fakeram7_64x25", 25, 64),
    ("fakeram_64x22", 22, 64),
    ("fakeram7_64x21", 21, 64),
    ("fakeram_64x20", 20, 64),
]
REGISTER_FILE = [
    ("fakeregfile_128x64", 64, 128),
    ("fakeregfile_64x64", 64, 64),
    ("fakeregfile_32x46", 46, 32),
]


def shell(name, width, depth, model, ports, connections):
    address = int(math.log2(depth)) - 1
    lines = [f"module {name} ("]
    lines += [f"    {port}," for port in ports[:-1]] + [f"    {ports[-1]}", ");"]
    lines = [line.format(a=address, w=width - 1) for line in lines]
    lines += [f"  {model} #(", f"      .WIDTH({width}),", f"      .DEPTH({depth})", "  ) u_model ("]
    lines += [f"      {item}," for item in connections[:-1]] + [f"      {connections[-1]}", "  );"]
    return lines + ["endmodule", ""]


def main():
    lines = ["// ASAP7 macro shells for simulation, written by gen_asap7_macros.py", ""]
    for name, width, depth in ONE_PORT:
        lines += shell(
            name, width, depth, "bhr_fakeram_model",
            ["input logic clk", "input logic ce_in", "input logic we_in",
             "input logic [{a}:0] addr_in", "input logic [{w}:0] wd_in",
             "output logic [{w}:0] rd_out"],
            [".clk    (clk)", ".ce_in  (ce_in)", ".we_in  (we_in)", ".addr_in(addr_in)",
             ".wd_in  (wd_in)", ".rd_out (rd_out)"])
    for name, width, depth in REGISTER_FILE:
        lines += shell(
            name, width, depth, "bhr_fakeregfile_model",
            ["input logic rclk", "input logic ren_in", "input logic [{a}:0] raddr_in",
             "output logic [{w}:0] rdata_out", "input logic wclk", "input logic wen_in",
             "input logic [{a}:0] waddr_in", "input logic [{w}:0] wdata_in",
             "input logic [{w}:0] wmask_in"],
            [".rclk     (rclk)", ".ren_in   (ren_in)", ".raddr_in (raddr_in)",
             ".rdata_out(rdata_out)", ".wclk     (wclk)", ".wen_in   (wen_in)",
             ".waddr_in (waddr_in)", ".wdata_in (wdata_in)", ".wmask_in (wmask_in)"])
    output = Path(__file__).with_name("asap7_macros.sv")
    output.write_text("\n".join(lines[:-1]) + "\n")
    print(f"wrote {output.name} with {len(ONE_PORT) + len(REGISTER_FILE)} shells")


if __name__ == "__main__":
    main()
