module cbm_eq_table
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels,
    localparam int unsigned PointW = $clog2(EqTablePoints),
    localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic read_i,
    input logic [IndexW-1:0] read_channel_i,
    input logic [PointW-1:0] read_point_i,
    output logic signed [EqTableValueW-1:0] read_value_o,
    output logic signed [EqTableSlopeW-1:0] read_slope_o,

    input logic [NumChannels-1:0] applied_on_i,
    input ram_req_t table_req_i,
    output ram_rsp_t table_rsp_o,
    output logic [NumChannels-1:0] table_change_o
);

  `include "cbm_assert.svh"

  localparam int unsigned WordW = EqTableValueW + EqTableSlopeW;
  localparam int unsigned Depth = NumChannels * EqTablePoints;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned WindowW = PointW + 1;
  localparam int unsigned HighW = RamAddrW - WindowW;

  // apb access decode
  logic [HighW-1:0] access_high;
  logic [PointW-1:0] access_point;
  logic access_odd;
  logic access_present;
  logic access_refused;
  logic [IndexW-1:0] access_channel;

  assign {access_high, access_point, access_odd} = table_req_i.addr;
  assign access_present = 32'(access_high) < NumChannels;
  assign access_channel = IndexW'(access_high);
  assign access_refused = !access_present || applied_on_i[access_channel];

  // access state
  typedef enum logic [1:0] {
    AccessIdle = 2'd0,
    AccessWait = 2'd1,
    AccessRead = 2'd2,
    AccessDone = 2'd3
  } access_state_e;

  access_state_e state_d, state_q;
  logic [EqTableValueW-1:0] staging_d, staging_q;
  ram_rsp_t rsp_d, rsp_q;
  logic [NumChannels-1:0] change_d, change_q;
  logic port_free;
  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;
  logic [AddrW-1:0] access_addr;
  logic odd_q;

  assign port_free   = !read_i;
  assign access_addr = AddrW'({access_channel, access_point});

  always_comb begin
    state_d = state_q;
    staging_d = staging_q;
    rsp_d = '0;
    change_d = '0;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = AddrW'({read_channel_i, read_point_i});
    ram_wdata = {staging_q, table_req_i.wdata[EqTableSlopeW-1:0]};

    if (read_i) begin
      ram_req = 1'b1;
    end

    unique case (state_q)
      AccessIdle: begin
        if (table_req_i.req) begin
          if (access_refused) begin
            rsp_d.ack = 1'b1;
            rsp_d.err = 1'b1;
            state_d   = AccessDone;
          end else if (table_req_i.we && !access_odd) begin
            staging_d = table_req_i.wdata[EqTableValueW-1:0];
            change_d[access_channel] = 1'b1;
            rsp_d.ack = 1'b1;
            state_d = AccessDone;
          end else begin
            state_d = AccessWait;
          end
        end
      end

      // the engine's reads keep the port, so the access takes the next free cycle
      AccessWait: begin
        if (access_refused) begin
          rsp_d.ack = 1'b1;
          rsp_d.err = 1'b1;
          state_d   = AccessDone;
        end else if (port_free) begin
          ram_req  = 1'b1;
          ram_we   = table_req_i.we;
          ram_addr = access_addr;
          if (table_req_i.we) begin
            change_d[access_channel] = 1'b1;
            rsp_d.ack = 1'b1;
            state_d = AccessDone;
          end else begin
            state_d = AccessRead;
          end
        end
      end

      AccessRead: begin
        rsp_d.ack = 1'b1;
        if (odd_q) begin
          rsp_d.rdata = ApbDataW'(signed'(ram_rdata[EqTableSlopeW-1:0]));
        end else begin
          rsp_d.rdata = ApbDataW'(signed'(ram_rdata[WordW-1:EqTableSlopeW]));
        end
        state_d = AccessDone;
      end

      // the requester drops req in the cycle after the ack
      AccessDone: begin
        state_d = AccessIdle;
      end

      default: begin
        state_d = AccessIdle;
      end
    endcase
  end

  // The state and the staged value drive the RAM's inputs, so they take the reset at an edge.
  // An asynchronous clear would change the inputs between edges, inside the macro's setup or
  // hold window, and could overwrite any word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= AccessIdle;
      staging_q <= '0;
    end else begin
      state_q   <= state_d;
      staging_q <= staging_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      change_q <= '0;
      odd_q <= 1'b0;
    end else begin
      rsp_q <= rsp_d;
      change_q <= change_d;
      odd_q <= access_odd;
    end
  end

  // table ram
  cbm_ram_sp #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i(clk_i),
      .req_i(ram_req),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_value_o = ram_rdata[WordW-1:EqTableSlopeW];
  assign read_slope_o = ram_rdata[EqTableSlopeW-1:0];
  assign table_rsp_o = rsp_q;
  assign table_change_o = change_q;

  // assertions
  localparam int unsigned AccessLimit = 256;

  logic read_q;
  logic [$clog2(AccessLimit+1)-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      waited_q <= '0;
    end else begin
      read_q <= read_i;
      if (state_q == AccessIdle || state_q == AccessDone) begin
        waited_q <= '0;
      end else if (32'(waited_q) < AccessLimit) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  `CBM_ASSERT_NEVER(a_read_range, read_i && 32'(read_channel_i) >= NumChannels, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_read_data_lost, read_q && state_q == AccessRead, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_ack_unrequested, table_rsp_o.ack && !table_req_i.req, clk_i, rst_ni)
  `CBM_ASSERT(a_request_held,
              state_q == AccessWait |-> table_req_i.req && $stable(table_req_i.addr), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_write_while_on, ram_req && ram_we && applied_on_i[access_channel], clk_i,
                    rst_ni)
  `CBM_ASSERT_NEVER(a_access_time, 32'(waited_q) >= AccessLimit - 1, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ack_known, table_rsp_o.ack, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_change_known, table_change_o, clk_i, rst_ni)
  `CBM_COVER(c_access_waited, state_q == AccessWait && !port_free, clk_i, rst_ni)
  `CBM_COVER(c_access_refused, table_rsp_o.ack && table_rsp_o.err, clk_i, rst_ni)

endmodule
