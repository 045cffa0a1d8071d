module cbm_mutant_eq_search
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input eq_sum_t acc_i,
    input eq_search_sum_t search_i,
    input logic sample_i,
    input logic scan_i,
    input logic peak_sample_i,
    input logic square_valid_i,
    input logic signed [63:0] square_re_i,
    input logic signed [63:0] square_im_i,
    input logic threshold_valid_i,
    input logic signed [63:0] threshold_product_i,

    // each copy's memory comes back from its own earlier result
    input logic memory_valid_gold_i,
    input logic [EqSearchLagW-1:0] memory_lag_gold_i,
    input logic memory_valid_gate_i,
    input logic [EqSearchLagW-1:0] memory_lag_gate_i
);

  localparam int unsigned MulW = 36;
  localparam int unsigned LagW = EqSearchLagW;

  logic signed [MulW-1:0] scan_re_gold, scan_re_gate, scan_im_gold, scan_im_gate;
  logic signed [MulW-1:0] noise_gold, noise_gate;
  logic noise_valid_gold, noise_valid_gate;
  logic [LagW-1:0] peak_lag_gold, peak_lag_gate;
  logic done_gold, done_gate, start_track_gold, start_track_gate;
  logic memory_valid_gold, memory_valid_gate;
  logic [LagW-1:0] memory_lag_gold, memory_lag_gate;
  logic [EqDelayW-1:0] delay_gold, delay_gate;
  logic signed [EqGainW-1:0] gain_re_gold, gain_re_gate, gain_im_gold, gain_im_gate;

  // the configuration binds u_gate to the faulted copy
  cbm_eq_engine_search u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .acc_i(acc_i),
      .search_i(search_i),
      .sample_i(sample_i),
      .scan_i(scan_i),
      .peak_sample_i(peak_sample_i),
      .square_valid_i(square_valid_i),
      .square_re_i(square_re_i),
      .square_im_i(square_im_i),
      .threshold_valid_i(threshold_valid_i),
      .threshold_product_i(threshold_product_i),
      .memory_valid_i(memory_valid_gold_i),
      .memory_lag_i(memory_lag_gold_i),
      .scan_re_o(scan_re_gold),
      .scan_im_o(scan_im_gold),
      .noise_o(noise_gold),
      .noise_valid_o(noise_valid_gold),
      .peak_lag_o(peak_lag_gold),
      .done_o(done_gold),
      .start_track_o(start_track_gold),
      .memory_valid_o(memory_valid_gold),
      .memory_lag_o(memory_lag_gold),
      .delay_o(delay_gold),
      .gain_re_o(gain_re_gold),
      .gain_im_o(gain_im_gold)
  );

  cbm_eq_engine_search u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .acc_i(acc_i),
      .search_i(search_i),
      .sample_i(sample_i),
      .scan_i(scan_i),
      .peak_sample_i(peak_sample_i),
      .square_valid_i(square_valid_i),
      .square_re_i(square_re_i),
      .square_im_i(square_im_i),
      .threshold_valid_i(threshold_valid_i),
      .threshold_product_i(threshold_product_i),
      .memory_valid_i(memory_valid_gate_i),
      .memory_lag_i(memory_lag_gate_i),
      .scan_re_o(scan_re_gate),
      .scan_im_o(scan_im_gate),
      .noise_o(noise_gate),
      .noise_valid_o(noise_valid_gate),
      .peak_lag_o(peak_lag_gate),
      .done_o(done_gate),
      .start_track_o(start_track_gate),
      .memory_valid_o(memory_valid_gate),
      .memory_lag_o(memory_lag_gate),
      .delay_o(delay_gate),
      .gain_re_o(gain_re_gate),
      .gain_im_o(gain_im_gate)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // a memory that is invalid in one copy may be valid with lag zero in the other, which no
  // search lag is near
  function automatic logic related(input logic valid_gold, input logic [LagW-1:0] lag_gold,
                                   input logic valid_gate, input logic [LagW-1:0] lag_gate);
    return (valid_gold == valid_gate && lag_gold == lag_gate)
        || (!valid_gold && valid_gate && lag_gate == '0);
  endfunction

  // registers other than the memory
  logic same_state;

  assign same_state = (u_gold.value_re_q == u_gate.value_re_q)
      && (u_gold.value_im_q == u_gate.value_im_q)
      && (u_gold.sample_q == u_gate.sample_q)
      && (u_gold.scan_q == u_gate.scan_q)
      && (u_gold.peak_sample_q == u_gate.peak_sample_q)
      && (u_gold.magnitude_q == u_gate.magnitude_q)
      && (u_gold.scan_re_q == u_gate.scan_re_q)
      && (u_gold.scan_im_q == u_gate.scan_im_q)
      && (u_gold.previous_q == u_gate.previous_q)
      && (u_gold.peak_q == u_gate.peak_q)
      && (u_gold.before_q == u_gate.before_q)
      && (u_gold.after_q == u_gate.after_q)
      && (u_gold.after_open_q == u_gate.after_open_q)
      && (u_gold.total_q == u_gate.total_q)
      && (u_gold.count_q == u_gate.count_q)
      && (u_gold.peak_lag_q == u_gate.peak_lag_q)
      && (u_gold.excluded_q == u_gate.excluded_q)
      && (u_gold.noise_q == u_gate.noise_q)
      && (u_gold.noise_stage_q == u_gate.noise_stage_q)
      && (u_gold.noise_valid_q == u_gate.noise_valid_q)
      && (u_gold.gain_re_q == u_gate.gain_re_q)
      && (u_gold.gain_im_q == u_gate.gain_im_q)
      && (u_gold.done_q == u_gate.done_q)
      && (u_gold.start_q == u_gate.start_q)
      && (u_gold.delay_q == u_gate.delay_q);

  // the peak names a search lag once a lag has been squared
  logic peak_in_range;

  assign peak_in_range = (u_gold.peak_lag_q >= LagW'(EqSearchLagFirst))
      || (u_gold.count_q == '0 && u_gold.noise_stage_q == '0 && !u_gold.noise_valid_q);

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (related(memory_valid_gold_i, memory_lag_gold_i, memory_valid_gate_i,
                    memory_lag_gate_i));
    // the engine's schedule, which the unit's own assertions check in every simulation
    assume (!(threshold_valid_i && !u_gold.noise_valid_q));
    assume (!(square_valid_i && 32'(u_gold.count_q) >= EqSearchLags));
  end

  always_comb begin
    if (started) begin
      assert (scan_re_gold == scan_re_gate);
      assert (scan_im_gold == scan_im_gate);
      assert (noise_gold == noise_gate);
      assert (noise_valid_gold == noise_valid_gate);
      assert (peak_lag_gold == peak_lag_gate);
      assert (done_gold == done_gate);
      assert (start_track_gold == start_track_gate);
      assert (delay_gold == delay_gate);
      assert (gain_re_gold == gain_re_gate);
      assert (gain_im_gold == gain_im_gate);
      assert (related(memory_valid_gold, memory_lag_gold, memory_valid_gate, memory_lag_gate));
`ifndef OUTPUTS_ONLY
      assert (same_state);
      assert (peak_in_range);
`endif
    end
  end
`endif

endmodule

config cbm_mutant_eq_search_config;
  design work.cbm_mutant_eq_search;
  default liblist work;
  instance cbm_mutant_eq_search.u_gate liblist gate work;
endconfig
