// behavioral one-port macro, simulation and lint only
module cbm_fakeram_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  // A request input that changes inside the setup window of an edge, with the write enabled
  // before or after the change, or inside the hold window of an edge that wrote, is an error,
  // because the macro may then write any word. A design whose inputs all come from clocked
  // registers changes them only in the time step of an edge, which is never flagged.
  localparam real SetupShare = 0.3;
  localparam real HoldShare = 0.1;

  int edges;
  realtime edge_time;
  realtime period;
  realtime write_change_time;
  logic edge_write;
  logic write_before;
  logic write_after;
  logic [AddrW+Width+1:0] inputs_before;

  initial begin
    edges = 0;
    edge_time = 0.0;
    period = 0.0;
    write_change_time = 0.0;
    edge_write = 1'b0;
    write_before = 1'b0;
    fork
      forever begin
        @(posedge clk);
        if (edges > 0) begin
          period = $realtime - edge_time;
        end
        if (edges > 1 && write_change_time > edge_time && write_change_time < $realtime &&
            $realtime - write_change_time < SetupShare * period) begin
          $error("%m: request changed %.3f before the write edge at %.3f, in its setup window",
                 $realtime - write_change_time, $realtime);
        end
        edges = edges + 1;
        edge_time = $realtime;
        edge_write = ce_in === 1'b1 && we_in === 1'b1;
      end
      // an event that leaves every input as it was is a step of a process, not a change
      forever begin
        @(ce_in or we_in or addr_in or wd_in);
        if ({ce_in, we_in, addr_in, wd_in} !== inputs_before) begin
          write_after = ce_in === 1'b1 && we_in === 1'b1;
          if (edges > 1 && $realtime > edge_time) begin
            if (write_before || write_after) begin
              write_change_time = $realtime;
            end
            if (edge_write && $realtime - edge_time < HoldShare * period) begin
              $error("%m: request changed %.3f after the write edge at %.3f, in its hold window",
                     $realtime - edge_time, edge_time);
            end
          end
          inputs_before = {ce_in, we_in, addr_in, wd_in};
          write_before  = write_after;
        end
      end
    join
  end
`endif

endmodule
