module cbm_top
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // adc sample buses
    input logic [NumInputs-1:0][AdcW-1:0] adc_data_i,
    input logic [NumInputs-1:0] adc_valid_i,
    input logic [NumInputs-1:0] adc_overrange_i,

    // apb4 slave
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

    // epoch record stream
    output logic [AxisDataW-1:0] rec_tdata_o,
    output logic rec_tvalid_o,
    input logic rec_tready_i,
    output logic rec_tlast_o,

    // timing outputs
    output logic pps_strobe_o,
    output logic [CodeW-1:0] pps_code_o,
    output logic ref10m_strobe_o,
    output logic [CodeW-1:0] ref10m_code_o,
    output logic prog_strobe_o,
    output logic [CodeW-1:0] prog_code_o,

    // transmit dac bus
    output logic [DacW-1:0] dac_data_o,
    output logic tx_on_o,
    output logic time_valid_o,

    output logic irq_o
);

  `include "cbm_assert.svh"

  // reset release
  logic rst_n;

  cbm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // configuration and control
  chz_cfg_t chz_cfg[NumInputs];
  chan_cfg_t chan_cfg[NumChannels];
  sel_cfg_t sel_cfg;
  dpll_cfg_t dpll_cfg;
  nco_cfg_t nco_cfg;
  logic [NumInputs-1:0] chz_reset;
  logic [NumChannels-1:0] chan_reset;
  logic [NumChannels-1:0] chan_retune;
  logic dpll_reset;
  logic time_load;
  local_time_t time_load_value;
  logic integ_preload;
  logic [LoopIntegW-1:0] integ_preload_value;
  ram_req_t chz_ram_req[NumInputs];
  ram_rsp_t chz_ram_rsp[NumInputs];
  ram_req_t mf_ram_req;
  ram_rsp_t mf_ram_rsp;
  ram_req_t eq_est_req;
  ram_rsp_t eq_est_rsp;
  ram_req_t eq_table_req;
  ram_rsp_t eq_table_rsp;
  logic [NumChannels-1:0] eq_clear;

  // frame grid
  frame_t frame;
  logic [$clog2(FrameCycles)-1:0] frame_phase;

  cbm_chz_frame u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .frame_o      (frame),
      .frame_phase_o(frame_phase)
  );

  // channelizers
  bin_pair_t   chz_bins  [NumInputs];
  chz_events_t chz_events[NumInputs];

  for (genvar input_index = 0; input_index < NumInputs; input_index++) begin : g_chz
    cbm_chz u_chz (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .soft_rst_i     (chz_reset[input_index]),
        .cfg_i          (chz_cfg[input_index]),
        .adc_data_i     (adc_data_i[input_index]),
        .adc_valid_i    (adc_valid_i[input_index]),
        .adc_overrange_i(adc_overrange_i[input_index]),
        .frame_i        (frame),
        .frame_phase_i  (frame_phase),
        .ram_req_i      (chz_ram_req[input_index]),
        .ram_rsp_o      (chz_ram_rsp[input_index]),
        .bins_o         (chz_bins[input_index]),
        .events_o       (chz_events[input_index])
    );
  end

  // channel sequencer
  token_t token;
  gen_t chan_gen[NumChannels];
  seq_cfg_t seq_cfg[NumChannels];
  logic [PhaseW-1:0] tune[NumChannels];

  // the sequencer and the mixer take only the fields they read
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_unit_cfg
    assign seq_cfg[channel] = '{
            enable: chan_cfg[channel].enable,
            input_sel: chan_cfg[channel].input_sel,
            bin: chan_cfg[channel].bin
        };
    assign tune[channel] = chan_cfg[channel].tune;
  end

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .bins_i      (chz_bins),
      .cfg_i       (seq_cfg),
      .chan_reset_i(chan_reset | chan_retune),
      .token_o     (token),
      .gen_o       (chan_gen)
  );

  // fine mixer and matched filter
  carrier_corr_t carrier_corr[NumChannels];
  mf_token_t mixed_token;
  mf_token_t filtered_token;
  logic [NumChannels-1:0] mixer_saturation;
  logic [NumChannels-1:0] mf_saturation;

  cbm_mixer #(
      .NumChannels(NumChannels)
  ) u_mixer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .token_i     (token),
      .tune_i      (tune),
      .corr_i      (carrier_corr),
      .token_o     (mixed_token),
      .saturation_o(mixer_saturation)
  );

  cbm_mf #(
      .NumChannels(NumChannels)
  ) u_mf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .token_i     (mixed_token),
      .chan_cfg_i  (chan_cfg),
      .ram_req_i   (mf_ram_req),
      .ram_rsp_o   (mf_ram_rsp),
      .token_o     (filtered_token),
      .saturation_o(mf_saturation)
  );

  // timing recovery, equalizer and carrier recovery
  interp_token_t interp_next;
  interp_token_t interp_token;
  interp_token_t eq_next;
  interp_token_t eq_token;
  symbol_token_t symbol_token;
  logic [NumChannels-1:0] lock_loss;
  logic [NumChannels-1:0] car_lock;
  logic [NumChannels-1:0] sym_lock;
  eq_state_t eq_state[NumChannels];
  logic [EqSettleW-1:0] eq_settle_count[NumChannels];
  logic [NumChannels-1:0] eq_path;
  logic [NumChannels-1:0] eq_change;
  logic [NumChannels-1:0] eq_saturation;
  logic [NumChannels-1:0] eq_limit;

  cbm_timing #(
      .NumChannels(NumChannels)
  ) u_timing (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (chan_cfg),
      .mf_i         (filtered_token),
      .car_lock_i   (car_lock),
      .interp_next_o(interp_next),
      .interp_o     (interp_token),
      .eq_next_i    (eq_next),
      .eq_i         (eq_token),
      .sym_lock_o   (sym_lock)
  );

  cbm_eq #(
      .NumChannels(NumChannels)
  ) u_eq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (chan_cfg),
      .settle_thresh_i(sel_cfg.eq_settle),
      .clear_i        (eq_clear),
      .car_lock_i     (car_lock),
      .sym_lock_i     (sym_lock),
      .interp_next_i  (interp_next),
      .interp_i       (interp_token),
      .est_req_i      (eq_est_req),
      .est_rsp_o      (eq_est_rsp),
      .table_req_i    (eq_table_req),
      .table_rsp_o    (eq_table_rsp),
      .eq_next_o      (eq_next),
      .eq_o           (eq_token),
      .state_o        (eq_state),
      .settle_count_o (eq_settle_count),
      .path_o         (eq_path),
      .change_o       (eq_change),
      .saturation_o   (eq_saturation),
      .limit_o        (eq_limit)
  );

  cbm_carrier #(
      .NumChannels(NumChannels)
  ) u_carrier (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (chan_cfg),
      .interp_i   (interp_token),
      .eq_i       (eq_token),
      .eq_state_i (eq_state),
      .symbol_o   (symbol_token),
      .corr_o     (carrier_corr),
      .lock_loss_o(lock_loss),
      .car_lock_o (car_lock)
  );

  // frame sync and time of arrival
  frame_event_t frame_event;
  chan_events_t frame_chan_events[NumChannels];
  logic [NumChannels-1:0] frame_lock;
  logic [NumChannels-1:0] polarity;
  frame_stamp_t frame_stamp;
  logic toa_request;
  frame_event_t toa_request_event;
  toa_snapshot_t toa_request_snapshot;
  logic [JamCountW-1:0] toa_request_jam_count;

  cbm_framesync #(
      .NumChannels(NumChannels)
  ) u_framesync (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .sym_i        (symbol_token),
      .cfg_i        (chan_cfg),
      .event_o      (frame_event),
      .chan_events_o(frame_chan_events),
      .frame_lock_o (frame_lock),
      .polarity_o   (polarity)
  );

  cbm_toa #(
      .NumChannels(NumChannels)
  ) u_toa (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sym_i              (symbol_token),
      .event_i            (frame_event),
      .stamp_i            (frame_stamp),
      .request_o          (toa_request),
      .request_event_o    (toa_request_event),
      .request_snapshot_o (toa_request_snapshot),
      .request_jam_count_o(toa_request_jam_count)
  );

  // epoch-rate arithmetic and record stream
  logic record_valid;
  epoch_record_t record;
  logic [NumChannels-1:0] request_overrun;
  logic record_drop;

  cbm_epoch #(
      .NumChannels(NumChannels)
  ) u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .request_i          (toa_request),
      .request_event_i    (toa_request_event),
      .request_snapshot_i (toa_request_snapshot),
      .request_jam_count_i(toa_request_jam_count),
      .cfg_i              (chan_cfg),
      .record_valid_o     (record_valid),
      .record_o           (record),
      .request_overrun_o  (request_overrun)
  );

  tx_record_t tx_record;
  logic tx_record_valid;
  tx_cfg_t tx_cfg;
  logic tx_reset;
  ram_req_t tx_ram_req;
  ram_rsp_t tx_ram_rsp;
  logic [cbm_regs_map_pkg::TxStateW-1:0] tx_state;
  logic tx_saturation;

  cbm_record u_record (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .record_i         (record),
      .record_valid_i   (record_valid),
      .tx_record_i      (tx_record),
      .tx_record_valid_i(tx_record_valid),
      .tdata_o          (rec_tdata_o),
      .tvalid_o         (rec_tvalid_o),
      .tready_i         (rec_tready_i),
      .tlast_o          (rec_tlast_o),
      .drop_o           (record_drop)
  );

  // reference selection and discipline loop
  ref_update_t ref_update;
  logic ref_live;
  channel_t ref_channel;
  logic ref_switch;
  logic ref_lost;
  logic signed [PhaseErrW-1:0] buildout;
  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] index_mismatch;
  logic [NumChannels-1:0] outlier;
  logic signed [FreqW-1:0] freq_word;
  logic jam;
  time_step_t jam_step;
  logic jammed;
  logic valid_clear;
  loop_state_e loop_state;
  logic [1:0] acq_index;
  logic signed [LoopIntegW-1:0] integ;
  logic integ_sat;
  time_events_t time_events;
  chan_events_t chan_events[NumChannels];

  // local time
  local_time_t local_time;
  logic [IncW-1:0] increment;
  logic [EpochCountW-1:0] epoch_count;
  logic [JamCountW-1:0] jam_count;
  edge_out_t edges[NumEdges];
  logic time_valid;
  logic time_loaded;
  logic epoch_tick;
  epoch_tick_t epoch_boundary;
  logic time_stepped;

  assign epoch_tick = edges[EdgeEpoch].strobe;

  cbm_refsel #(
      .NumChannels(NumChannels)
  ) u_refsel (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .soft_rst_i      (dpll_reset),
      .cfg_i           (sel_cfg),
      .chan_cfg_i      (chan_cfg),
      .gen_i           (chan_gen),
      .chan_events_i   (chan_events),
      .eq_state_i      (eq_state),
      .eq_change_i     (eq_change),
      .local_period_i  (nco_cfg.epoch_period),
      .tx_enable_i     (tx_cfg.enable),
      .tx_ref_id_i     (tx_cfg.ref_id),
      .record_i        (record),
      .record_valid_i  (record_valid),
      .epoch_tick_i    (epoch_tick),
      .jammed_i        (jammed),
      .jam_i           (jam),
      .time_load_i     (time_load),
      .update_o        (ref_update),
      .ref_live_o      (ref_live),
      .ref_channel_o   (ref_channel),
      .ref_switch_o    (ref_switch),
      .ref_lost_o      (ref_lost),
      .buildout_o      (buildout),
      .eligible_o      (eligible),
      .index_mismatch_o(index_mismatch),
      .outlier_o       (outlier)
  );

  cbm_dpll u_dpll (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .soft_rst_i     (dpll_reset),
      .cfg_i          (dpll_cfg),
      .update_i       (ref_update),
      .ref_live_i     (ref_live),
      .ref_switch_i   (ref_switch),
      .ref_lost_i     (ref_lost),
      .epoch_tick_i   (epoch_tick),
      .time_load_i    (time_load),
      .time_valid_i   (time_valid),
      .preload_i      (integ_preload),
      .preload_value_i(integ_preload_value),
      .freq_o         (freq_word),
      .jam_o          (jam),
      .jam_step_o     (jam_step),
      .jammed_o       (jammed),
      .valid_clear_o  (valid_clear),
      .state_o        (loop_state),
      .acq_index_o    (acq_index),
      .integ_o        (integ),
      .integ_sat_o    (integ_sat),
      .events_o       (time_events)
  );

  // time nco and edge generators
  cbm_nco u_nco (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (nco_cfg),
      .freq_i             (freq_word),
      .jam_i              (jam),
      .jam_step_i         (jam_step),
      .load_i             (time_load),
      .load_time_i        (time_load_value),
      .valid_clear_i      (valid_clear),
      .frame_i            (frame),
      .frame_phase_i      (frame_phase),
      .time_o             (local_time),
      .increment_o        (increment),
      .epoch_count_o      (epoch_count),
      .jam_count_o        (jam_count),
      .frame_stamp_o      (frame_stamp),
      // the ToA estimator reads the held stamp at detection, so the capture strobe has no user
      /* verilator lint_off PINCONNECTEMPTY */
      .frame_stamp_valid_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .edges_o            (edges),
      .epoch_o            (epoch_boundary),
      .stepped_o          (time_stepped),
      .time_valid_o       (time_valid),
      .loaded_o           (time_loaded)
  );

  // transmitter
  cbm_tx u_tx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .soft_rst_i    (tx_reset),
      .cfg_i         (tx_cfg),
      .time_i        (local_time),
      .epoch_i       (epoch_boundary),
      .epoch_period_i(nco_cfg.epoch_period),
      .stepped_i     (time_stepped),
      .jam_count_i   (jam_count),
      .frame_phase_i (frame_phase),
      .ram_req_i     (tx_ram_req),
      .ram_rsp_o     (tx_ram_rsp),
      .dac_data_o    (dac_data_o),
      .tx_on_o       (tx_on_o),
      .state_o       (tx_state),
      .saturation_o  (tx_saturation),
      .record_valid_o(tx_record_valid),
      .record_o      (tx_record)
  );

  // per-channel events and lock status
  logic [NumChannels-1:0] car_lock_q;
  logic [NumChannels-1:0] sym_lock_q;
  demod_events_t demod_events[NumChannels];

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_events
    always_comb begin
      chan_events[channel] = frame_chan_events[channel];
      chan_events[channel].lock_loss = frame_chan_events[channel].lock_loss | lock_loss[channel];
      chan_events[channel].request_overrun = request_overrun[channel];
      chan_events[channel].index_mismatch = index_mismatch[channel];
      chan_events[channel].outlier = outlier[channel];
      demod_events[channel].mixer_saturation = mixer_saturation[channel];
      demod_events[channel].mf_saturation = mf_saturation[channel];
      demod_events[channel].eq_saturation = eq_saturation[channel];
      demod_events[channel].eq_limit = eq_limit[channel];
    end

    // lock flags follow the channel's latest symbol token
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        car_lock_q[channel] <= 1'b0;
        sym_lock_q[channel] <= 1'b0;
      end else if (symbol_token.slot && symbol_token.channel == channel_t'(channel)) begin
        car_lock_q[channel] <= symbol_token.car_lock;
        sym_lock_q[channel] <= symbol_token.sym_lock;
      end
    end
  end

  // register block
  cbm_regs #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .chz_cfg_o            (chz_cfg),
      .chan_cfg_o           (chan_cfg),
      .sel_cfg_o            (sel_cfg),
      .dpll_cfg_o           (dpll_cfg),
      .nco_cfg_o            (nco_cfg),
      .tx_cfg_o             (tx_cfg),
      .epoch_tick_i         (epoch_tick),
      .chz_reset_o          (chz_reset),
      .chan_reset_o         (chan_reset),
      .chan_retune_o        (chan_retune),
      .dpll_reset_o         (dpll_reset),
      .tx_reset_o           (tx_reset),
      .time_load_o          (time_load),
      .time_load_value_o    (time_load_value),
      .integ_preload_o      (integ_preload),
      .integ_preload_value_o(integ_preload_value),
      .chz_ram_req_o        (chz_ram_req),
      .chz_ram_rsp_i        (chz_ram_rsp),
      .mf_ram_req_o         (mf_ram_req),
      .mf_ram_rsp_i         (mf_ram_rsp),
      .tx_ram_req_o         (tx_ram_req),
      .tx_ram_rsp_i         (tx_ram_rsp),
      .eq_est_req_o         (eq_est_req),
      .eq_est_rsp_i         (eq_est_rsp),
      .eq_table_req_o       (eq_table_req),
      .eq_table_rsp_i       (eq_table_rsp),
      .eq_clear_o           (eq_clear),
      .eq_state_i           (eq_state),
      .eq_settle_count_i    (eq_settle_count),
      .eq_path_i            (eq_path),
      .chz_events_i         (chz_events),
      .chan_events_i        (chan_events),
      .demod_events_i       (demod_events),
      .time_events_i        (time_events),
      .record_drop_i        (record_drop),
      .loop_state_i         (loop_state),
      .ref_valid_i          (ref_live),
      .ref_channel_i        (ref_channel),
      .time_valid_i         (time_valid),
      .car_lock_i           (car_lock_q),
      .sym_lock_i           (sym_lock_q),
      .frame_lock_i         (frame_lock),
      .local_time_i         (local_time),
      .frame_i              (frame),
      .freq_word_i          (freq_word),
      .integ_i              (integ),
      .polarity_i           (polarity),
      .buildout_i           (buildout),
      .eligible_i           (eligible),
      .acq_index_i          (acq_index),
      .integ_sat_i          (integ_sat),
      .increment_i          (increment),
      .epoch_count_i        (epoch_count),
      .jam_count_i          (jam_count),
      .time_loaded_i        (time_loaded),
      .tx_state_i           (tx_state),
      .tx_saturation_i      (tx_saturation),
      .irq_o                (irq_o)
  );

  // timing outputs
  assign pps_strobe_o = edges[EdgePps].strobe;
  assign pps_code_o = edges[EdgePps].code;
  assign ref10m_strobe_o = edges[Edge10M].strobe;
  assign ref10m_code_o = edges[Edge10M].code;
  assign prog_strobe_o = edges[EdgeProg].strobe;
  assign prog_code_o = edges[EdgeProg].code;
  assign time_valid_o = time_valid;

  `CBM_ASSERT_NEVER(a_stream_in_reset, rec_tvalid_o && !rst_n, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_ready_in_reset, pready_o && !rst_n, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  `CBM_ASSERT_KNOWN(a_strobes_known, {pps_strobe_o, ref10m_strobe_o, prog_strobe_o}, clk_i, rst_n)

endmodule
