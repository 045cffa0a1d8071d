`include "cbm_assert.svh"

module cbm_chz_coef
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic        [FftIndexW-1:0] read_index_i,
    input  ram_req_t                    ram_req_i,
    output ram_rsp_t                    ram_rsp_o,
    output logic signed [ WinCoefW-1:0] coef_o      [WinPorts],
    output logic                        coef_valid_o
);

  localparam int unsigned WordAddrW = $clog2(CoefWords);
  localparam int unsigned SlotW = $clog2(WinPorts);

  typedef enum logic [2:0] {
    AccessIdle,
    AccessRead,
    AccessMerge,
    AccessReply,
    AccessDone
  } access_state_e;

  access_state_e state_q;
  access_state_e state_d;
  logic [WordAddrW-1:0] word_q;
  logic [SlotW-1:0] slot_q;
  logic write_q;
  logic [WinCoefW-1:0] wdata_q;
  ram_rsp_t rsp_q;
  ram_rsp_t rsp_d;

  logic ram_req;
  logic ram_we;
  logic [WordAddrW-1:0] ram_addr;
  logic [CoefWordW-1:0] ram_wdata;
  logic [CoefWordW-1:0] ram_rdata;
  logic [CoefWordW-1:0] merged;
  logic window_read;
  logic window_read_q;
  logic request_in_range;

  // tap j sits in word j mod 16, slot j / 16
  assign request_in_range = ram_req_i.addr < RamAddrW'(ProtoTaps);

  always_comb begin
    merged = ram_rdata;
    merged[slot_q*WinCoefW+:WinCoefW] = wdata_q;
  end

  always_comb begin
    state_d = state_q;
    rsp_d   = '0;
    unique case (state_q)
      AccessIdle: begin
        if (ram_req_i.req) begin
          if (enable_i || !request_in_range) begin
            rsp_d.ack = 1'b1;
            rsp_d.err = 1'b1;
            state_d   = AccessDone;
          end else begin
            state_d = AccessRead;
          end
        end
      end
      AccessRead: state_d = write_q ? AccessMerge : AccessReply;
      AccessMerge: state_d = AccessReply;
      AccessReply: begin
        rsp_d.ack   = 1'b1;
        rsp_d.rdata = ApbDataW'($signed(ram_rdata[slot_q*WinCoefW+:WinCoefW]));
        if (write_q) begin
          rsp_d.rdata = '0;
        end
        state_d = AccessDone;
      end
      AccessDone: state_d = AccessIdle;
      default: state_d = AccessIdle;
    endcase
  end

  // The access state and the request it holds drive the RAM's inputs, so they take the reset
  // at an edge. An asynchronous clear would change the inputs between edges, inside the
  // macro's setup or hold window, and could overwrite any word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= AccessIdle;
      word_q  <= '0;
      slot_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == AccessIdle && ram_req_i.req) begin
        word_q  <= ram_req_i.addr[WordAddrW-1:0];
        slot_q  <= ram_req_i.addr[WordAddrW+:SlotW];
        write_q <= ram_req_i.we;
        wdata_q <= ram_req_i.wdata[WinCoefW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      window_read_q <= 1'b0;
    end else begin
      rsp_q <= rsp_d;
      window_read_q <= window_read;
    end
  end

  // the window owns the port whenever no access is in progress and the channelizer runs
  assign window_read = enable_i && (state_q == AccessIdle || state_q == AccessDone);

  // the address holds the access's word except while the window reads, so that nothing but
  // the access state moves it in the cycles around a write
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = word_q;
    ram_wdata = merged;
    if (state_q == AccessRead) begin
      ram_req = 1'b1;
    end else if (state_q == AccessMerge) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end else if (window_read) begin
      ram_req  = 1'b1;
      ram_addr = read_index_i;
    end
  end

  cbm_ram_sp #(
      .Depth(CoefWords),
      .Width(CoefWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  for (genvar port = 0; port < WinPorts; port++) begin : g_port
    assign coef_o[port] = ram_rdata[port*WinCoefW+:WinCoefW];
  end

  assign coef_valid_o = window_read_q;
  assign ram_rsp_o = rsp_q;

  `CBM_ASSERT(AckIsPulse, rsp_q.ack |=> !rsp_q.ack, clk_i, rst_ni)
  `CBM_ASSERT(ErrOnlyWithAck, rsp_q.err |-> rsp_q.ack, clk_i, rst_ni)
  `CBM_ASSERT(AckAnswersRequest, rsp_q.ack |-> $past(ram_req_i.req), clk_i, rst_ni)
  `CBM_COVER(CoverErrAccess, rsp_q.ack && rsp_q.err, clk_i, rst_ni)
  `CBM_COVER(CoverWriteAccess, (state_q == AccessMerge), clk_i, rst_ni)

endmodule
