module cbm_regs_shadow
  import cbm_pkg::*;
  import cbm_regs_map_pkg::*;
  import cbm_nco_pkg::PhaseErrW;
#(
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input reg_access_t access_i,
    input logic epoch_tick_i,

    input local_time_t local_time_i,
    input logic [FreqW-1:0] freq_word_i,
    input logic [LoopIntegW-1:0] integ_i,
    input logic signed [PhaseErrW-1:0] buildout_i,
    input logic [IncW-1:0] increment_i,

    output chan_cfg_t chan_cfg_o[NumChannels],
    output sel_cfg_t sel_cfg_o,
    output dpll_cfg_t dpll_cfg_o,
    output nco_cfg_t nco_cfg_o,
    output tx_cfg_t tx_cfg_o,
    output logic [NumChannels-1:0] chan_retune_o,
    output logic time_load_o,
    output local_time_t time_load_value_o,
    output logic integ_preload_o,
    output logic [LoopIntegW-1:0] integ_preload_value_o,
    output logic commit_o,

    output logic commit_armed_o,
    output logic cfg_view_o,
    output chan_cfg_t chan_view_o[NumChannels],
    output sel_cfg_t sel_view_o,
    output dpll_cfg_t dpll_view_o,
    output nco_cfg_t nco_view_o,
    output tx_cfg_t tx_view_o,
    output local_time_t time_snap_o,
    output logic [31:0] freq_hi_o,
    output logic [31:0] integ_hi_o,
    output logic [31:0] buildout_hi_o,
    output logic [31:0] increment_hi_o
);

  `include "cbm_assert.svh"

  // decoded access
  logic reg_write;
  logic reg_read;
  logic win_global;
  logic win_chan;
  logic win_sel;
  logic win_dpll;
  logic win_nco;
  logic win_tx;
  logic [7:0] offset;
  logic [6:0] window_offset;
  channel_t chan_index;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [31:0] set_bits;

  assign reg_write = access_i.write;
  assign reg_read = access_i.read;
  assign win_global = access_i.win_global;
  assign win_chan = access_i.win_chan;
  assign win_sel = access_i.win_sel;
  assign win_dpll = access_i.win_dpll;
  assign win_nco = access_i.win_nco;
  assign win_tx = access_i.win_tx;
  assign offset = access_i.offset;
  assign window_offset = access_i.window_offset;
  assign chan_index = access_i.chan_index;
  assign wdata = access_i.wdata;
  assign strb = access_i.strb;
  assign set_bits = access_i.set_bits;

  // register state
  logic [NumChannels-1:0] chan_enable_q;
  logic [NumChannels-1:0] chan_enable_d;
  chan_cfg_t chan_shadow_q[NumChannels];
  chan_cfg_t chan_shadow_d[NumChannels];
  chan_cfg_t chan_active_q[NumChannels];
  chan_cfg_t chan_active_d[NumChannels];
  logic [NumChannels-1:0] chan_retune_q;
  logic [NumChannels-1:0] chan_retune_d;

  sel_cfg_t sel_shadow_q;
  sel_cfg_t sel_shadow_d;
  sel_cfg_t sel_active_q;
  sel_cfg_t sel_active_d;
  dpll_cfg_t dpll_shadow_q;
  dpll_cfg_t dpll_shadow_d;
  dpll_cfg_t dpll_active_q;
  dpll_cfg_t dpll_active_d;
  nco_cfg_t nco_shadow_q;
  nco_cfg_t nco_shadow_d;
  nco_cfg_t nco_active_q;
  nco_cfg_t nco_active_d;
  tx_cfg_t tx_shadow_q;
  tx_cfg_t tx_shadow_d;
  tx_cfg_t tx_active_q;
  tx_cfg_t tx_active_d;

  logic commit_armed_q;
  logic commit_armed_d;
  logic commit_now_q;
  logic commit_now_d;
  logic commit;
  logic cfg_view_q;
  logic cfg_view_d;

  local_time_t time_snap_q;
  local_time_t time_snap_d;
  logic [31:0] freq_hi_q;
  logic [31:0] freq_hi_d;
  logic [31:0] integ_hi_q;
  logic [31:0] integ_hi_d;
  logic [31:0] buildout_hi_q;
  logic [31:0] buildout_hi_d;
  logic [31:0] increment_hi_q;
  logic [31:0] increment_hi_d;
  local_time_t load_value_q;
  local_time_t load_value_d;
  logic time_load_q;
  logic time_load_d;
  logic [LoopIntegW-1:0] preload_value_q;
  logic [LoopIntegW-1:0] preload_value_d;
  logic integ_preload_q;
  logic integ_preload_d;

  // commit at the tick after arming, or the cycle after a commit-now write
  assign commit = commit_now_q || (commit_armed_q && epoch_tick_i);

  // commit and view control
  always_comb begin
    commit_armed_d = commit_armed_q && !commit;
    commit_now_d = 1'b0;
    cfg_view_d = cfg_view_q;

    if (reg_write && win_global) begin
      unique case (offset)
        RegCommit: begin
          commit_armed_d = commit_armed_d || set_bits[0];
          commit_now_d   = set_bits[1];
        end
        RegCfgView: cfg_view_d = strb[0] ? wdata[0] : cfg_view_q;
        default: ;
      endcase
    end
  end

  // channel registers
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic selected;

      selected = reg_write && win_chan && (32'(chan_index) == c);
      chan_enable_d[c] = chan_enable_q[c];
      chan_shadow_d[c] = chan_shadow_q[c];
      chan_active_d[c] = commit ? chan_shadow_q[c] : chan_active_q[c];
      chan_retune_d[c] = commit && ((chan_shadow_q[c].input_sel != chan_active_q[c].input_sel) ||
                                    (chan_shadow_q[c].bin != chan_active_q[c].bin) ||
                                    (chan_shadow_q[c].tune != chan_active_q[c].tune));

      if (selected && window_offset == ChanCtrl && strb[0]) begin
        chan_enable_d[c] = wdata[0];
      end
      if (selected && chan_access(window_offset) == AccSh) begin
        chan_shadow_d[c] = chan_update(
          chan_shadow_q[c],
          window_offset,
          merge(
            chan_image(chan_shadow_q[c], window_offset), wdata, strb)
        );
      end
    end
  end

  // selector, loop and time registers
  always_comb begin
    sel_shadow_d = sel_shadow_q;
    dpll_shadow_d = dpll_shadow_q;
    nco_shadow_d = nco_shadow_q;
    sel_active_d = commit ? sel_shadow_q : sel_active_q;
    dpll_active_d = commit ? dpll_shadow_q : dpll_active_q;
    nco_active_d = commit ? nco_shadow_q : nco_active_q;
    preload_value_d = preload_value_q;
    load_value_d = load_value_q;
    integ_preload_d = 1'b0;
    time_load_d = 1'b0;
    time_snap_d = time_snap_q;
    freq_hi_d = freq_hi_q;
    integ_hi_d = integ_hi_q;
    buildout_hi_d = buildout_hi_q;
    increment_hi_d = increment_hi_q;

    if (reg_write && win_sel) begin
      sel_shadow_d =
          sel_update(sel_shadow_q, offset, merge(sel_image(sel_shadow_q, offset), wdata, strb));
    end

    if (reg_write && win_dpll) begin
      unique case (offset)
        DpllPreloadLo: preload_value_d[31:0] = merge(preload_value_q[31:0], wdata, strb);
        DpllPreloadHi: preload_value_d[63:32] = merge(preload_value_q[63:32], wdata, strb);
        DpllPreload:   integ_preload_d = set_bits[0];
        default: begin
          dpll_shadow_d = dpll_update(dpll_shadow_q, offset,
                                      merge(dpll_image(dpll_shadow_q, offset), wdata, strb));
        end
      endcase
    end

    if (reg_write && win_nco) begin
      if (offset == NcoLoad) begin
        time_load_d = set_bits[0];
      end else if (nco_access(offset) == AccRw) begin
        load_value_d = time_update(
          load_value_q,
          offset,
          NcoLoadNs,
          merge(
            time_image(load_value_q, offset, NcoLoadNs), wdata, strb)
        );
      end else begin
        nco_shadow_d =
            nco_update(nco_shadow_q, offset, merge(nco_image(nco_shadow_q, offset), wdata, strb));
      end
    end

    // reading the low word latches the rest of a wide value
    if (reg_read && win_nco && offset == NcoTimeNs) begin
      time_snap_d = local_time_i;
    end
    if (reg_read && win_dpll && offset == DpllFreqLo) begin
      freq_hi_d = 32'(signed'(freq_word_i[FreqW-1:32]));
    end
    if (reg_read && win_dpll && offset == DpllIntegLo) begin
      integ_hi_d = integ_i[63:32];
    end
    if (reg_read && win_sel && offset == SelBuildoutLo) begin
      buildout_hi_d = 32'(signed'(buildout_i[PhaseErrW-1:32]));
    end
    if (reg_read && win_nco && offset == NcoIncrementLo) begin
      increment_hi_d = 32'(increment_i[IncW-1:32]);
    end
  end

  // transmitter registers, all shadowed
  always_comb begin
    tx_shadow_d = tx_shadow_q;
    tx_active_d = commit ? tx_shadow_q : tx_active_q;
    if (reg_write && win_tx && tx_access(offset) == AccSh) begin
      tx_shadow_d =
          tx_update(tx_shadow_q, offset, merge(tx_image(tx_shadow_q, offset), wdata, strb));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_armed_q <= 1'b0;
      commit_now_q <= 1'b0;
      cfg_view_q <= 1'b0;
      chan_retune_q <= '0;
      chan_enable_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        chan_shadow_q[c] <= ChanCfgReset;
        chan_active_q[c] <= ChanCfgReset;
      end
      sel_shadow_q <= SelCfgReset;
      sel_active_q <= SelCfgReset;
      dpll_shadow_q <= DpllCfgReset;
      dpll_active_q <= DpllCfgReset;
      nco_shadow_q <= NcoCfgReset;
      nco_active_q <= NcoCfgReset;
      tx_shadow_q <= TxCfgReset;
      tx_active_q <= TxCfgReset;
      time_snap_q <= '0;
      freq_hi_q <= '0;
      integ_hi_q <= '0;
      buildout_hi_q <= '0;
      increment_hi_q <= '0;
      load_value_q <= '0;
      time_load_q <= 1'b0;
      preload_value_q <= '0;
      integ_preload_q <= 1'b0;
    end else begin
      commit_armed_q <= commit_armed_d;
      commit_now_q <= commit_now_d;
      cfg_view_q <= cfg_view_d;
      chan_retune_q <= chan_retune_d;
      chan_enable_q <= chan_enable_d;
      chan_shadow_q <= chan_shadow_d;
      chan_active_q <= chan_active_d;
      sel_shadow_q <= sel_shadow_d;
      sel_active_q <= sel_active_d;
      dpll_shadow_q <= dpll_shadow_d;
      dpll_active_q <= dpll_active_d;
      nco_shadow_q <= nco_shadow_d;
      nco_active_q <= nco_active_d;
      tx_shadow_q <= tx_shadow_d;
      tx_active_q <= tx_active_d;
      time_snap_q <= time_snap_d;
      freq_hi_q <= freq_hi_d;
      integ_hi_q <= integ_hi_d;
      buildout_hi_q <= buildout_hi_d;
      increment_hi_q <= increment_hi_d;
      load_value_q <= load_value_d;
      time_load_q <= time_load_d;
      preload_value_q <= preload_value_d;
      integ_preload_q <= integ_preload_d;
    end
  end

  // active and viewed copies
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg_o[c] = chan_active_q[c];
      chan_cfg_o[c].enable = chan_enable_q[c];
      chan_view_o[c] = cfg_view_q ? chan_active_q[c] : chan_shadow_q[c];
      chan_view_o[c].enable = chan_enable_q[c];
    end
  end

  assign sel_cfg_o = sel_active_q;
  assign dpll_cfg_o = dpll_active_q;
  assign nco_cfg_o = nco_active_q;
  assign tx_cfg_o = tx_active_q;
  assign chan_retune_o = chan_retune_q;
  assign time_load_o = time_load_q;
  assign time_load_value_o = load_value_q;
  assign integ_preload_o = integ_preload_q;
  assign integ_preload_value_o = preload_value_q;
  assign commit_o = commit;
  assign commit_armed_o = commit_armed_q;
  assign cfg_view_o = cfg_view_q;
  assign sel_view_o = cfg_view_q ? sel_active_q : sel_shadow_q;
  assign dpll_view_o = cfg_view_q ? dpll_active_q : dpll_shadow_q;
  assign nco_view_o = cfg_view_q ? nco_active_q : nco_shadow_q;
  assign tx_view_o = cfg_view_q ? tx_active_q : tx_shadow_q;
  assign time_snap_o = time_snap_q;
  assign freq_hi_o = freq_hi_q;
  assign integ_hi_o = integ_hi_q;
  assign buildout_hi_o = buildout_hi_q;
  assign increment_hi_o = increment_hi_q;

  // the other groups own the rest of the access
  logic unused_access;
  assign unused_access = ^{set_bits[31:2], access_i.win_chz, access_i.win_rec, access_i.chz_index};

  // the low words are read live
  logic unused_low;
  assign unused_low = ^{freq_word_i[31:0], integ_i[31:0], buildout_i[31:0], increment_i[31:0]};

  // assertions
  `CBM_ASSERT(a_retune_after_commit, |chan_retune_q |-> $past(commit), clk_i, rst_ni)
  `CBM_ASSERT(a_active_holds, !$past(commit) |-> $stable(sel_active_q) && $stable(nco_active_q)
                              && $stable(tx_active_q), clk_i, rst_ni)
  `CBM_COVER(c_commit_tick, commit_armed_q && epoch_tick_i, clk_i, rst_ni)
  `CBM_COVER(c_shadow_write_on_commit,
             commit && reg_write && (win_chan || win_sel || win_dpll || win_nco), clk_i, rst_ni)

endmodule
