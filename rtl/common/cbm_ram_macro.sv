// tiles ASAP7 one-port macros to the requested depth and width
module cbm_ram_macro #(
  parameter int unsigned Depth = 512,
  parameter int unsigned Width = 18,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic clk_i,
  input  logic req_i,
  input  logic we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // macro choice by depth
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth = (Depth <= 64) ? 256 : (Depth <= 256) ? 32 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedW = Tiles * MacroWidth;

  logic [MacroAddrW-1:0] macro_addr;
  logic [PaddedW-1:0] wdata_padded;
  // the last tile's spare columns are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedW-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_addr = MacroAddrW'(addr_i);
  assign wdata_padded = PaddedW'(wdata_i);

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    if (MacroDepth == 64) begin : g_64x256
      fakeram7_64x256 u_ram (
        .clk(clk_i),
        .ce_in(req_i),
        .we_in(we_i),
        .addr_in(macro_addr),
        .wd_in(wdata_padded[tile*MacroWidth+:MacroWidth]),
        .rd_out(rdata_padded[tile*MacroWidth+:MacroWidth])
      );
    end else if (MacroDepth == 256) begin : g_256x32
      fakeram7_256x32 u_ram (
        .clk(clk_i),
        .ce_in(req_i),
        .we_in(we_i),
        .addr_in(macro_addr),
        .wd_in(wdata_padded[tile*MacroWidth+:MacroWidth]),
        .rd_out(rdata_padded[tile*MacroWidth+:MacroWidth])
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_ram (
        .clk(clk_i),
        .ce_in(req_i),
        .we_in(we_i),
        .addr_in(macro_addr),
        .wd_in(wdata_padded[tile*MacroWidth+:MacroWidth]),
        .rd_out(rdata_padded[tile*MacroWidth+:MacroWidth])
      );
    end
  end

  assign rdata_o = rdata_padded[Width-1:0];

endmodule
