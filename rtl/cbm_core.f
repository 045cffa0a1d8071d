+incdir+common
common/cbm_pkg.sv
chz/cbm_chz_pkg.sv
chz/cbm_chz_twiddle_pkg.sv
demod/cbm_sincos_pkg.sv
demod/cbm_norm_pkg.sv
demod/cbm_timing_pkg.sv
time/cbm_nco_pkg.sv
time/cbm_refsel_pkg.sv
regs/cbm_regs_map_pkg.sv
tx/cbm_tx_interp_pkg.sv
tx/cbm_tx_pkg.sv
common/cbm_rst_sync.sv
common/cbm_fifo.sv
common/cbm_mul_pipe.sv
common/cbm_add_pipe.sv
common/cbm_ram_sp.sv
common/cbm_ram_macro.sv
chz/cbm_chz_frame.sv
chz/cbm_chz_round.sv
chz/cbm_chz_twiddle.sv
chz/cbm_chz_input.sv
chz/cbm_chz_hist.sv
chz/cbm_chz_coef.sv
chz/cbm_chz_window.sv
chz/cbm_chz_cmul.sv
chz/cbm_chz_sdf.sv
chz/cbm_chz_fft.sv
chz/cbm_chz.sv
demod/cbm_seq.sv
demod/cbm_sincos.sv
demod/cbm_mixer.sv
demod/cbm_mf.sv
demod/cbm_timing_interp.sv
demod/cbm_timing_detector.sv
demod/cbm_timing_lock.sv
demod/cbm_timing_filter.sv
demod/cbm_timing.sv
demod/cbm_eq_pkg.sv
demod/cbm_eq_control.sv
demod/cbm_eq_estimate.sv
demod/cbm_eq_history.sv
demod/cbm_eq_sum.sv
demod/cbm_eq_taps.sv
demod/cbm_eq_table.sv
demod/cbm_eq_engine_queue.sv
demod/cbm_eq_engine_mul.sv
demod/cbm_eq_engine_sums.sv
demod/cbm_eq_engine_update.sv
demod/cbm_eq_engine_search.sv
demod/cbm_eq_engine_form.sv
demod/cbm_eq_engine_result.sv
demod/cbm_eq_engine.sv
demod/cbm_eq.sv
demod/cbm_carrier_detect.sv
demod/cbm_carrier_lock.sv
demod/cbm_carrier_loop.sv
demod/cbm_carrier.sv
demod/cbm_framesync.sv
time/cbm_toa.sv
time/cbm_epoch_arith.sv
time/cbm_epoch.sv
time/cbm_edge.sv
time/cbm_nco.sv
time/cbm_refsel_quality.sv
time/cbm_refsel_marker.sv
time/cbm_refsel_rank.sv
time/cbm_refsel.sv
time/cbm_dpll.sv
tx/cbm_tx_frame.sv
tx/cbm_tx_shape.sv
tx/cbm_tx_interp.sv
tx/cbm_tx_mix.sv
tx/cbm_tx.sv
regs/cbm_regs_counter.sv
regs/cbm_regs_shadow.sv
regs/cbm_regs_status.sv
regs/cbm_regs.sv
regs/cbm_record.sv
top/cbm_top.sv
