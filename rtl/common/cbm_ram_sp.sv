// one-port RAM, no write mask; read data one cycle after the address
module cbm_ram_sp #(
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

  localparam int unsigned MacroBits = 4096;

  if (Depth * Width > MacroBits) begin : g_macro
    // arrays past the flop limit map to the platform's one-port macros
    cbm_ram_macro #(
      .Depth(Depth),
      .Width(Width)
    ) u_macro (
      .clk_i(clk_i),
      .req_i(req_i),
      .we_i(we_i),
      .addr_i(addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
