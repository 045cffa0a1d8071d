module cbm_regs
  import cbm_pkg::*;
  import cbm_regs_map_pkg::*;
  import cbm_nco_pkg::PhaseErrW;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [ApbDataW/8-1:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output chz_cfg_t chz_cfg_o[NumInputs],
    output chan_cfg_t chan_cfg_o[NumChannels],
    output sel_cfg_t sel_cfg_o,
    output dpll_cfg_t dpll_cfg_o,
    output nco_cfg_t nco_cfg_o,
    output tx_cfg_t tx_cfg_o,
    input logic epoch_tick_i,

    output logic [NumInputs-1:0] chz_reset_o,
    output logic [NumChannels-1:0] chan_reset_o,
    output logic [NumChannels-1:0] chan_retune_o,
    output logic dpll_reset_o,
    output logic tx_reset_o,
    output logic time_load_o,
    output local_time_t time_load_value_o,
    output logic integ_preload_o,
    output logic [LoopIntegW-1:0] integ_preload_value_o,

    output ram_req_t chz_ram_req_o [NumInputs],
    input  ram_rsp_t chz_ram_rsp_i [NumInputs],
    output ram_req_t mf_ram_req_o,
    input  ram_rsp_t mf_ram_rsp_i,
    output ram_req_t tx_ram_req_o,
    input  ram_rsp_t tx_ram_rsp_i,
    output ram_req_t eq_est_req_o,
    input  ram_rsp_t eq_est_rsp_i,
    output ram_req_t eq_table_req_o,
    input  ram_rsp_t eq_table_rsp_i,

    output logic [NumChannels-1:0] eq_clear_o,
    input eq_state_t eq_state_i[NumChannels],
    input logic [EqSettleW-1:0] eq_settle_count_i[NumChannels],
    input logic [NumChannels-1:0] eq_path_i,

    input chz_events_t chz_events_i[NumInputs],
    input chan_events_t chan_events_i[NumChannels],
    input demod_events_t demod_events_i[NumChannels],
    input time_events_t time_events_i,
    input logic record_drop_i,

    input loop_state_e loop_state_i,
    input logic ref_valid_i,
    input channel_t ref_channel_i,
    input logic time_valid_i,
    input logic [NumChannels-1:0] car_lock_i,
    input logic [NumChannels-1:0] sym_lock_i,
    input logic [NumChannels-1:0] frame_lock_i,
    input local_time_t local_time_i,
    input frame_t frame_i,
    input logic [FreqW-1:0] freq_word_i,
    input logic [LoopIntegW-1:0] integ_i,
    input logic [NumChannels-1:0] polarity_i,
    input logic signed [PhaseErrW-1:0] buildout_i,
    input logic [NumChannels-1:0] eligible_i,
    input logic [$clog2(AcqSteps)-1:0] acq_index_i,
    input logic integ_sat_i,
    input logic [IncW-1:0] increment_i,
    input logic [EpochCountW-1:0] epoch_count_i,
    input logic [JamCountW-1:0] jam_count_i,
    input logic time_loaded_i,
    input logic [TxStateW-1:0] tx_state_i,
    input logic tx_saturation_i,

    output logic irq_o
);

  `include "cbm_assert.svh"

  localparam int unsigned MfTarget = NumInputs;
  localparam int unsigned TxTarget = NumInputs + 1;
  localparam int unsigned EstTarget = NumInputs + 2;
  localparam int unsigned TableTarget = NumInputs + 3;
  localparam int unsigned TargetW = $clog2(NumInputs + 4);
  localparam int unsigned ChzCountW = 32;

  // address fields
  logic [7:0] offset;
  logic [6:0] window_offset;
  logic [InputW-1:0] chz_index;
  channel_t chan_index;
  logic [4:0] mf_tap;
  logic [InputW-1:0] coef_input;
  logic [ProtoTapW-1:0] coef_tap;
  logic [$clog2(TxPulseWords)-1:0] pulse_word;
  channel_t est_channel;
  logic [$clog2(EqEstWindowWords)-1:0] est_word;
  channel_t table_channel;
  logic [$clog2(EqTableWords)-1:0] table_word;

  assign offset = {paddr_i[7:2], 2'b00};
  assign window_offset = {paddr_i[6:2], 2'b00};
  assign chz_index = paddr_i[7];
  assign chan_index = paddr_i[9:7];
  assign mf_tap = paddr_i[6:2];
  assign coef_input = paddr_i[11];
  assign coef_tap = paddr_i[10:2];
  assign pulse_word = paddr_i[10:2];
  assign est_channel = paddr_i[10:8];
  assign est_word = paddr_i[7:2];
  assign table_channel = paddr_i[13:11];
  assign table_word = paddr_i[10:2];

  logic win_global;
  logic win_chz;
  logic win_chan;
  logic win_sel;
  logic win_dpll;
  logic win_nco;
  logic win_rec;
  logic win_tx;
  logic win_pulse;
  logic win_mf;
  logic win_coef;
  logic win_est;
  logic win_table;
  logic win_ram;

  assign win_global = (paddr_i[15:8] == 8'h00);
  assign win_chz = (paddr_i[15:8] == 8'h01);
  assign win_chan = (paddr_i[15:10] == 6'b0000_01);
  assign win_sel = (paddr_i[15:8] == 8'h08);
  assign win_dpll = (paddr_i[15:8] == 8'h09);
  assign win_nco = (paddr_i[15:8] == 8'h0A);
  assign win_rec = (paddr_i[15:8] == 8'h0B);
  assign win_tx = (paddr_i[15:8] == 8'h0C);
  assign win_pulse = (paddr_i[15:11] == 5'b0011_0);
  assign win_mf = (paddr_i[15:10] == 6'b0010_00);
  assign win_coef = (paddr_i[15:12] == 4'b0100);
  assign win_est = (paddr_i[15:11] == 5'b0010_1);
  assign win_table = (paddr_i[15:14] == 2'b10);
  assign win_ram = win_mf || win_coef || win_pulse || win_est || win_table;

  // register groups
  reg_access_t decoded;
  logic commit;
  logic commit_armed;
  logic cfg_view;
  chan_cfg_t chan_view[NumChannels];
  sel_cfg_t sel_view;
  dpll_cfg_t dpll_view;
  nco_cfg_t nco_view;
  tx_cfg_t tx_view;
  logic tx_saturation;
  local_time_t time_snap;
  local_time_t load_value;
  logic [LoopIntegW-1:0] preload_value;
  logic [31:0] freq_hi;
  logic [31:0] integ_hi;
  logic [31:0] buildout_hi;
  logic [31:0] increment_hi;

  chz_cfg_t chz_cfg[NumInputs];
  logic chz_overrange[NumInputs];
  logic [ChzStages-1:0] chz_saturation[NumInputs];
  logic [ChzStages-1:0] chz_overflow[NumInputs];
  logic [ChzCountW-1:0] chz_invalid_count[NumInputs];
  logic [ChzCountW-1:0] chz_overrange_count[NumInputs];
  demod_events_t chan_flags[NumChannels];
  logic [CounterW-1:0] chan_count[NumChannels][ChanCounters];
  logic [CounterW-1:0] drop_count;
  logic [31:0] int_status;
  logic [31:0] int_enable;

  // apb and ram access state
  logic ready_q;
  logic ready_d;
  logic error_q;
  logic error_d;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic ram_busy_q;
  logic ram_busy_d;
  logic ram_we_q;
  logic ram_we_d;
  logic [RamAddrW-1:0] ram_addr_q;
  logic [RamAddrW-1:0] ram_addr_d;
  logic [31:0] ram_wdata_q;
  logic [31:0] ram_wdata_d;
  logic [TargetW-1:0] ram_target_q;
  logic [TargetW-1:0] ram_target_d;
  ram_rsp_t ram_rsp;

  // decode
  access_e access;
  logic present;
  logic [31:0] read_value;
  logic [TargetW-1:0] ram_target;
  logic [RamAddrW-1:0] ram_addr;
  logic decode_error;
  logic setup;
  logic reg_write;
  logic reg_read;
  logic [31:0] set_bits;

  // an access phase with no decode behind it began while the block was in reset, so it is
  // decoded late instead of hanging the bus
  assign setup = psel_i && (!penable_i || (!ready_q && !ram_busy_q));
  assign set_bits = pwdata_i & strobe_mask(pstrb_i);

  always_comb begin
    access = AccNone;
    present = 1'b1;
    read_value = '0;
    ram_target = '0;
    ram_addr = '0;

    if (win_global) begin
      unique case (offset)
        RegId: begin
          access = AccRo;
          read_value = BlockId;
        end
        RegBuild: begin
          access = AccRo;
          read_value[3:0] = 4'(NumInputs);
          read_value[11:8] = 4'(NumChannels);
        end
        RegCommit: begin
          access = AccW1p;
          read_value[0] = commit_armed;
        end
        RegCfgView: begin
          access = AccRw;
          read_value[0] = cfg_view;
        end
        RegSoftReset: access = AccW1p;
        RegIntStatus: begin
          access = AccW1c;
          read_value = int_status;
        end
        RegIntEnable: begin
          access = AccRw;
          read_value = int_enable;
        end
        RegStatus: begin
          access = AccRo;
          read_value[0] = time_valid_i;
          read_value[5:4] = loop_state_i;
          read_value[8] = ref_valid_i;
          read_value[14:12] = ref_channel_i;
        end
        RegFrame: begin
          access = AccRo;
          read_value = frame_i;
        end
        default: access = AccNone;
      endcase
    end else if (win_chz) begin
      unique case (window_offset)
        ChzCtrl: access = AccRw;
        ChzFlags: access = AccW1c;
        ChzInvalid, ChzOverrange: access = AccWc;
        default: access = AccNone;
      endcase
      present = (32'(chz_index) < NumInputs);
      for (int n = 0; n < NumInputs; n++) begin
        if (32'(chz_index) == n) begin
          unique case (window_offset)
            ChzCtrl: begin
              read_value[0] = chz_cfg[n].enable;
              read_value[1] = chz_cfg[n].dc_enable;
              read_value[12:8] = chz_cfg[n].dc_shift;
            end
            ChzFlags: begin
              read_value[0] = chz_overrange[n];
              read_value[8+:ChzStages] = chz_saturation[n];
              read_value[16+:ChzStages] = chz_overflow[n];
            end
            ChzInvalid: read_value = chz_invalid_count[n];
            ChzOverrange: read_value = chz_overrange_count[n];
            default: read_value = '0;
          endcase
        end
      end
    end else if (win_chan) begin
      access  = chan_access(window_offset);
      present = (32'(chan_index) < NumChannels);
      for (int c = 0; c < NumChannels; c++) begin
        if (32'(chan_index) == c) begin
          if (window_offset == ChanStatus) begin
            read_value[0] = car_lock_i[c];
            read_value[1] = sym_lock_i[c];
            read_value[2] = frame_lock_i[c];
            read_value[3] = polarity_i[c];
          end else if (window_offset == ChanFlags) begin
            read_value[FlagMixerSat] = chan_flags[c].mixer_saturation;
            read_value[FlagMfSat] = chan_flags[c].mf_saturation;
            read_value[FlagEqSat] = chan_flags[c].eq_saturation;
            read_value[FlagEqLimit] = chan_flags[c].eq_limit;
          end else if (window_offset == ChanEqStatus) begin
            read_value[EqStatusOn] = eq_state_i[c].on;
            read_value[EqStatusAdapt] = eq_state_i[c].adapt;
            read_value[EqStatusSettled] = eq_state_i[c].settled;
            read_value[EqStatusPath] = eq_path_i[c];
            read_value[EqStatusEcho+:$bits(echo_state_e)] = eq_state_i[c].echo;
            read_value[EqStatusSettleCount+:EqSettleW] = eq_settle_count_i[c];
          end else if (window_offset == ChanEqClear) begin
            read_value = '0;
          end else if (access == AccWc) begin
            read_value[CounterW-1:0] = chan_count[c][window_offset[4:2]];
          end else begin
            read_value = chan_image(chan_view[c], window_offset);
          end
        end
      end
    end else if (win_sel) begin
      access = sel_access(offset);
      unique case (offset)
        SelEligible: read_value[NumChannels-1:0] = eligible_i;
        SelBuildoutLo: read_value = buildout_i[31:0];
        SelBuildoutHi: read_value = buildout_hi;
        default: read_value = sel_image(sel_view, offset);
      endcase
    end else if (win_dpll) begin
      access = dpll_access(offset);
      unique case (offset)
        DpllFreqLo: read_value = freq_word_i[31:0];
        DpllFreqHi: read_value = freq_hi;
        DpllIntegLo: read_value = integ_i[31:0];
        DpllIntegHi: read_value = integ_hi;
        DpllPreloadLo: read_value = preload_value[31:0];
        DpllPreloadHi: read_value = preload_value[63:32];
        DpllPreload: read_value = '0;
        DpllStatus: begin
          read_value[1:0] = acq_index_i;
          read_value[8]   = integ_sat_i;
        end
        default: read_value = dpll_image(dpll_view, offset);
      endcase
    end else if (win_nco) begin
      access = nco_access(offset);
      unique case (offset)
        NcoTimeNs: read_value[NsW-1:0] = local_time_i.ns;
        NcoIncrementLo: read_value = increment_i[31:0];
        NcoIncrementHi: read_value = increment_hi;
        NcoEpochCount: read_value = epoch_count_i;
        NcoJamCount: read_value[JamCountW-1:0] = jam_count_i;
        default: begin
          if (access == AccRo) begin
            read_value = time_image(time_snap, offset, NcoTimeNs);
          end else if (access == AccRw) begin
            read_value = time_image(load_value, offset, NcoLoadNs);
          end else if (access == AccSh) begin
            read_value = nco_image(nco_view, offset);
          end
        end
      endcase
    end else if (win_rec) begin
      if (offset == RecDrop) begin
        access = AccWc;
        read_value[CounterW-1:0] = drop_count;
      end
    end else if (win_tx) begin
      access = tx_access(offset);
      unique case (offset)
        TxState: read_value[TxStateW-1:0] = tx_state_i;
        TxFlags: read_value[0] = tx_saturation;
        default: read_value = tx_image(tx_view, offset);
      endcase
    end else if (win_pulse) begin
      access = AccRw;
      ram_target = TargetW'(TxTarget);
      ram_addr = RamAddrW'(pulse_word);
    end else if (win_mf) begin
      access = (32'(mf_tap) < MfUnique) ? AccRw : AccNone;
      present = (32'(chan_index) < NumChannels);
      ram_target = TargetW'(MfTarget);
      ram_addr = RamAddrW'({chan_index, mf_tap});
    end else if (win_coef) begin
      access = AccRw;
      present = (32'(coef_input) < NumInputs);
      ram_target = TargetW'(coef_input);
      ram_addr = RamAddrW'(coef_tap);
    end else if (win_est) begin
      access = (32'(est_word) < EqEstWords) ? AccRw : AccNone;
      present = (32'(est_channel) < NumChannels);
      ram_target = TargetW'(EstTarget);
      ram_addr = RamAddrW'({est_channel, est_word});
    end else if (win_table) begin
      access = AccRw;
      present = (32'(table_channel) < NumChannels);
      ram_target = TargetW'(TableTarget);
      ram_addr = RamAddrW'({table_channel, table_word});
    end
  end

  // a coefficient RAM has no write mask, so only whole-word writes reach it
  assign decode_error = (access == AccNone) || (pwrite_i && (access == AccRo)) ||
      (pwrite_i && win_ram && (pstrb_i != '1));
  assign reg_write = setup && pwrite_i && !decode_error && present && !win_ram;
  assign reg_read = setup && !pwrite_i && !decode_error && present && !win_ram;

  always_comb begin
    decoded = '0;
    decoded.write = reg_write;
    decoded.read = reg_read;
    decoded.win_global = win_global;
    decoded.win_chz = win_chz;
    decoded.win_chan = win_chan;
    decoded.win_sel = win_sel;
    decoded.win_dpll = win_dpll;
    decoded.win_nco = win_nco;
    decoded.win_rec = win_rec;
    decoded.win_tx = win_tx;
    decoded.offset = offset;
    decoded.window_offset = window_offset;
    decoded.chz_index = chz_index;
    decoded.chan_index = chan_index;
    decoded.wdata = pwdata_i;
    decoded.strb = pstrb_i;
    decoded.set_bits = set_bits;
  end

  cbm_regs_shadow #(
      .NumChannels(NumChannels)
  ) u_shadow (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .access_i(decoded),
      .epoch_tick_i(epoch_tick_i),
      .local_time_i(local_time_i),
      .freq_word_i(freq_word_i),
      .integ_i(integ_i),
      .buildout_i(buildout_i),
      .increment_i(increment_i),
      .chan_cfg_o(chan_cfg_o),
      .sel_cfg_o(sel_cfg_o),
      .dpll_cfg_o(dpll_cfg_o),
      .nco_cfg_o(nco_cfg_o),
      .tx_cfg_o(tx_cfg_o),
      .chan_retune_o(chan_retune_o),
      .time_load_o(time_load_o),
      .time_load_value_o(load_value),
      .integ_preload_o(integ_preload_o),
      .integ_preload_value_o(preload_value),
      .commit_o(commit),
      .commit_armed_o(commit_armed),
      .cfg_view_o(cfg_view),
      .chan_view_o(chan_view),
      .sel_view_o(sel_view),
      .dpll_view_o(dpll_view),
      .nco_view_o(nco_view),
      .tx_view_o(tx_view),
      .time_snap_o(time_snap),
      .freq_hi_o(freq_hi),
      .integ_hi_o(integ_hi),
      .buildout_hi_o(buildout_hi),
      .increment_hi_o(increment_hi)
  );

  cbm_regs_status #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .ChzCountW  (ChzCountW)
  ) u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .access_i(decoded),
      .commit_i(commit),
      .chz_events_i(chz_events_i),
      .chan_events_i(chan_events_i),
      .demod_events_i(demod_events_i),
      .time_events_i(time_events_i),
      .record_drop_i(record_drop_i),
      .time_loaded_i(time_loaded_i),
      .tx_saturation_i(tx_saturation_i),
      .chz_cfg_o(chz_cfg),
      .chz_reset_o(chz_reset_o),
      .chan_reset_o(chan_reset_o),
      .eq_clear_o(eq_clear_o),
      .dpll_reset_o(dpll_reset_o),
      .tx_reset_o(tx_reset_o),
      .irq_o(irq_o),
      .int_status_o(int_status),
      .int_enable_o(int_enable),
      .chz_overrange_o(chz_overrange),
      .chz_saturation_o(chz_saturation),
      .chz_overflow_o(chz_overflow),
      .chz_invalid_count_o(chz_invalid_count),
      .chz_overrange_count_o(chz_overrange_count),
      .chan_flags_o(chan_flags),
      .chan_count_o(chan_count),
      .drop_count_o(drop_count),
      .tx_saturation_o(tx_saturation)
  );

  // apb response and ram request
  always_comb begin
    ram_rsp = '0;
    for (int n = 0; n < NumInputs; n++) begin
      if (32'(ram_target_q) == n) begin
        ram_rsp = chz_ram_rsp_i[n];
      end
    end
    if (32'(ram_target_q) == MfTarget) begin
      ram_rsp = mf_ram_rsp_i;
    end
    if (32'(ram_target_q) == TxTarget) begin
      ram_rsp = tx_ram_rsp_i;
    end
    if (32'(ram_target_q) == EstTarget) begin
      ram_rsp = eq_est_rsp_i;
    end
    if (32'(ram_target_q) == TableTarget) begin
      ram_rsp = eq_table_rsp_i;
    end
  end

  always_comb begin
    ready_d = ready_q;
    error_d = error_q;
    rdata_d = rdata_q;
    ram_busy_d = ram_busy_q;
    ram_we_d = ram_we_q;
    ram_addr_d = ram_addr_q;
    ram_wdata_d = ram_wdata_q;
    ram_target_d = ram_target_q;

    if (setup) begin
      if (win_ram && present && !decode_error) begin
        ram_busy_d = 1'b1;
        ram_we_d = pwrite_i;
        ram_addr_d = ram_addr;
        ram_wdata_d = pwdata_i;
        ram_target_d = ram_target;
      end else begin
        ready_d = 1'b1;
        error_d = decode_error;
        rdata_d = (!pwrite_i && !decode_error && present) ? read_value : '0;
      end
    end

    if (ram_busy_q && ram_rsp.ack) begin
      ram_busy_d = 1'b0;
      ready_d = 1'b1;
      error_d = ram_rsp.err;
      rdata_d = (ram_we_q || ram_rsp.err) ? '0 : ram_rsp.rdata;
    end

    if (psel_i && penable_i && ready_q) begin
      ready_d = 1'b0;
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= ready_d;
      error_q <= error_d;
      rdata_q <= rdata_d;
    end
  end

  // The request reaches the equalizer's pulse table RAM without a register between, so it
  // takes the reset at an edge. An asynchronous clear would change the RAM's inputs between
  // edges, inside the macro's setup or hold window.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_busy_q <= 1'b0;
      ram_we_q <= 1'b0;
      ram_addr_q <= '0;
      ram_wdata_q <= '0;
      ram_target_q <= '0;
    end else begin
      ram_busy_q <= ram_busy_d;
      ram_we_q <= ram_we_d;
      ram_addr_q <= ram_addr_d;
      ram_wdata_q <= ram_wdata_d;
      ram_target_q <= ram_target_d;
    end
  end

  // ram requests
  always_comb begin
    for (int n = 0; n < NumInputs; n++) begin
      chz_ram_req_o[n].req = ram_busy_q && (32'(ram_target_q) == n);
      chz_ram_req_o[n].we = ram_we_q;
      chz_ram_req_o[n].addr = ram_addr_q;
      chz_ram_req_o[n].wdata = ram_wdata_q;
    end
    mf_ram_req_o.req = ram_busy_q && (32'(ram_target_q) == MfTarget);
    mf_ram_req_o.we = ram_we_q;
    mf_ram_req_o.addr = ram_addr_q;
    mf_ram_req_o.wdata = ram_wdata_q;
    tx_ram_req_o.req = ram_busy_q && (32'(ram_target_q) == TxTarget);
    tx_ram_req_o.we = ram_we_q;
    tx_ram_req_o.addr = ram_addr_q;
    tx_ram_req_o.wdata = ram_wdata_q;
    eq_est_req_o.req = ram_busy_q && (32'(ram_target_q) == EstTarget);
    eq_est_req_o.we = ram_we_q;
    eq_est_req_o.addr = ram_addr_q;
    eq_est_req_o.wdata = ram_wdata_q;
    eq_table_req_o.req = ram_busy_q && (32'(ram_target_q) == TableTarget);
    eq_table_req_o.we = ram_we_q;
    eq_table_req_o.addr = ram_addr_q;
    eq_table_req_o.wdata = ram_wdata_q;
  end

  assign chz_cfg_o = chz_cfg;
  assign time_load_value_o = load_value;
  assign integ_preload_value_o = preload_value;
  assign prdata_o = rdata_q;
  assign pready_o = ready_q;
  assign pslverr_o = error_q;

  // protection is ignored and accesses are word aligned
  logic unused_bus;
  assign unused_bus = ^{pprot_i, paddr_i[1:0]};

  // assertions
  localparam int unsigned EstWordW = $clog2(EqEstWindowWords);
  localparam int unsigned TableWordW = $clog2(EqTableWords);

  logic [EstWordW-1:0] est_req_word;
  logic [RamAddrW-EstWordW-1:0] est_req_channel;
  logic [RamAddrW-TableWordW-1:0] table_req_channel;

  assign est_req_word = eq_est_req_o.addr[EstWordW-1:0];
  assign est_req_channel = eq_est_req_o.addr[RamAddrW-1:EstWordW];
  assign table_req_channel = eq_table_req_o.addr[RamAddrW-1:TableWordW];

  `CBM_ASSERT_NEVER(a_ready_outside_access, pready_o && !(psel_i && penable_i), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_setup_while_busy, setup && (ready_q || ram_busy_q), clk_i, rst_ni)
  `CBM_ASSERT(a_ram_hold, ram_busy_q && !ram_rsp.ack |=> ram_busy_q && $stable(ram_addr_q), clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_mf_ack_unrequested, mf_ram_rsp_i.ack && !mf_ram_req_o.req, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_tx_ack_unrequested, tx_ram_rsp_i.ack && !tx_ram_req_o.req, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_est_ack_unrequested, eq_est_rsp_i.ack && !eq_est_req_o.req, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_table_ack_unrequested, eq_table_rsp_i.ack && !eq_table_req_o.req, clk_i,
                    rst_ni)
  `CBM_ASSERT_NEVER(a_est_word_range, eq_est_req_o.req && (32'(est_req_word) >= EqEstWords), clk_i,
                    rst_ni)
  `CBM_ASSERT_NEVER(a_est_channel_range, eq_est_req_o.req && (32'(est_req_channel) >= NumChannels),
                    clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_table_channel_range,
                    eq_table_req_o.req && (32'(table_req_channel) >= NumChannels), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_write_and_read, reg_write && reg_read, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ready_known, pready_o, clk_i, rst_ni)

  for (genvar n = 0; n < NumInputs; n++) begin : g_chz_ack
    `CBM_ASSERT_NEVER(a_chz_ack_unrequested, chz_ram_rsp_i[n].ack && !chz_ram_req_o[n].req, clk_i,
                      rst_ni)
  end

endmodule
