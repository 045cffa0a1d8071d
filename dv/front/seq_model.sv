// expected tokens of one sequencer, from its ports alone
module seq_model
  import cbm_pkg::*;
#(
    parameter string Name = "seq",
    parameter int unsigned NumInputs = 2,
    parameter int unsigned NumChannels = 8,
    parameter int Latency = 18,
    parameter int ResetDelay = 3
) (
    input logic clk_i,
    input int cycle_i,
    input logic active_i,
    input bin_pair_t bins_i[NumInputs],
    input seq_cfg_t chan_cfg_i[NumChannels],
    input logic [NumChannels-1:0] chan_reset_i,
    input token_t token_i
);

  localparam int Frames = 64;
  localparam int MaxResets = 4096;

  int passed = 0;
  int failed = 0;

  // frame starts, keyed by frame modulo Frames
  int frame_start[Frames];
  frame_t frame_tag[Frames];
  frame_t last_frame;
  bit seen_frame = 0;
  int first_start = -1;

  // captures per channel and frame
  bit capture_valid[NumChannels][Frames];
  frame_t capture_tag[NumChannels][Frames];
  int capture_cycle[NumChannels][Frames];
  bin_sample_t capture_sample[NumChannels][Frames];

  // reset history
  int reset_cycle[NumChannels][MaxResets];
  int reset_count[NumChannels];
  int last_token_cycle[NumChannels];

  // pairs per input and frame, since a sample counts only from a whole frame of its input
  int pair_count[NumInputs][Frames];
  frame_t pair_tag[NumInputs][Frames];
  int cut_tokens = 0;

  // bins seen with valid data at the expected cycle, per input
  bit [NumBins-1:0] bins_checked[NumInputs];
  int input_of_capture[NumChannels][Frames];
  int bin_of_capture[NumChannels][Frames];

  token_t prev_token;
  bit prev_checked = 0;
  frame_t last_out_frame;
  int valid_tokens = 0;

  initial begin
    for (int c = 0; c < NumChannels; c++) begin
      reset_count[c] = 0;
      last_token_cycle[c] = -1000;
    end
    for (int i = 0; i < NumInputs; i++) begin
      bins_checked[i] = '0;
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("%s cycle %0d: %s", Name, cycle_i, what);
      end
    end
  endfunction

  function automatic int resets_in(int c, int from, int to);
    int n = 0;
    for (int k = 0; k < reset_count[c]; k++) begin
      if (reset_cycle[c][k] >= from && reset_cycle[c][k] <= to) begin
        n++;
      end
    end
    return n;
  endfunction

  always @(negedge clk_i) begin
    if (active_i) begin
      // frame starts, seen on any running input
      begin
        bit any_valid;
        frame_t frame_now;
        any_valid = 0;
        frame_now = '0;
        for (int i = NumInputs - 1; i >= 0; i--) begin
          if (bins_i[i].valid) begin
            any_valid = 1;
            frame_now = bins_i[i].frame;
          end
        end
        if (any_valid && (!seen_frame || frame_now != last_frame)) begin
          frame_start[frame_now%Frames] = cycle_i;
          frame_tag[frame_now%Frames]   = frame_now;
          if (first_start < 0) begin
            first_start = cycle_i;
          end
        end
        if (any_valid) begin
          last_frame = frame_now;
          seen_frame = 1;
        end
      end

      // pair counts
      for (int i = 0; i < NumInputs; i++) begin
        if (bins_i[i].valid) begin
          int slot;
          slot = bins_i[i].frame % Frames;
          if (pair_tag[i][slot] != bins_i[i].frame || pair_count[i][slot] == 0) begin
            pair_tag[i][slot]   = bins_i[i].frame;
            pair_count[i][slot] = 0;
          end
          pair_count[i][slot]++;
        end
      end

      // captures under the configuration presented with the pair
      for (int c = 0; c < NumChannels; c++) begin
        int sel;
        int slot;
        sel = int'(chan_cfg_i[c].input_sel);
        if (chan_cfg_i[c].enable && sel < NumInputs && bins_i[sel].valid &&
            bins_i[sel].bin_even[BinW-1:1] == chan_cfg_i[c].bin[BinW-1:1]) begin
          slot = bins_i[sel].frame % Frames;
          capture_valid[c][slot] = 1;
          capture_tag[c][slot] = bins_i[sel].frame;
          capture_cycle[c][slot] = cycle_i;
          capture_sample[c][slot] = chan_cfg_i[c].bin[0] ? bins_i[sel].sample_odd :
              bins_i[sel].sample_even;
          input_of_capture[c][slot] = sel;
          bin_of_capture[c][slot] = int'(chan_cfg_i[c].bin);
        end
      end

      for (int c = 0; c < NumChannels; c++) begin
        if (chan_reset_i[c]) begin
          reset_cycle[c][reset_count[c]] = cycle_i;
          reset_count[c]++;
        end
      end

      // outgoing token
      if (first_start >= 0 && cycle_i >= first_start + Latency) begin
        if (token_i.slot) begin
          int c;
          int f;
          int expected_cycle;
          bit expect_valid;
          bit expect_reset;
          int gen;
          bit presented;
          bit captured;
          bit whole;
          c = int'(token_i.channel);
          f = token_i.frame % Frames;
          presented = frame_tag[f] == token_i.frame;
          expected_cycle = frame_start[f] + Latency + 2 * c;
          if (presented) begin
            check(cycle_i == expected_cycle, $sformatf(
                  "channel %0d frame %0d left at %0d, expected %0d",
                  c,
                  token_i.frame,
                  cycle_i,
                  expected_cycle
                  ));
          end else begin
            check(!token_i.data_valid, "data in a frame that was never presented");
          end
          if (c == 0 && prev_checked) begin
            check(token_i.frame == last_out_frame + 1, "output frame numbers do not count on");
          end
          if (c == 0) begin
            last_out_frame = token_i.frame;
          end
          if (c >= NumChannels) begin
            check(
                !token_i.data_valid && !token_i.channel_reset && token_i.gen == '0 &&
                      token_i.sample == '0,
                "idle slot carries data");
          end else begin
            captured = presented && capture_valid[c][f] && capture_tag[c][f] == token_i.frame &&
                resets_in(c, capture_cycle[c][f], cycle_i - ResetDelay) == 0;
            whole = captured && pair_tag[input_of_capture[c][f]][f] == token_i.frame &&
                pair_count[input_of_capture[c][f]][f] == FrameCycles;
            expect_valid = captured && whole;
            if (captured && !whole) begin
              cut_tokens++;
            end
            expect_reset =
                resets_in(c, last_token_cycle[c] - ResetDelay + 1, cycle_i - ResetDelay) != 0;
            gen = resets_in(c, -1, cycle_i - ResetDelay);
            check(token_i.data_valid == expect_valid, $sformatf(
                  "channel %0d data_valid %0d, expected %0d", c, token_i.data_valid, expect_valid));
            check(token_i.channel_reset == expect_reset, $sformatf(
                  "channel %0d channel_reset %0d, expected %0d",
                  c,
                  token_i.channel_reset,
                  expect_reset
                  ));
            check(token_i.gen == gen_t'(gen), $sformatf(
                  "channel %0d gen %0d, expected %0d", c, token_i.gen, gen % 16));
            if (expect_valid) begin
              check(token_i.sample == capture_sample[c][f], $sformatf(
                    "channel %0d frame %0d sample %h, expected %h",
                    c,
                    token_i.frame,
                    token_i.sample,
                    capture_sample[c][f]
                    ));
              if (token_i.sample == capture_sample[c][f] && cycle_i == expected_cycle) begin
                bins_checked[input_of_capture[c][f]][bin_of_capture[c][f]] = 1'b1;
              end
              valid_tokens++;
            end else begin
              check(token_i.sample == '0, "invalid token carries a sample");
            end
            last_token_cycle[c] = cycle_i;
          end
        end else if (prev_checked) begin
          check(prev_token.slot, "two cycles in a row without a slot flag");
          check(token_i.channel == prev_token.channel && token_i.frame == prev_token.frame,
                "second cycle of a slot changed channel or frame");
          check(!token_i.data_valid && !token_i.channel_reset,
                "second cycle of a slot carries flags");
        end
        if (prev_checked && token_i.slot && prev_token.slot) begin
          check(0, "two slot flags in a row");
        end
        if (prev_checked && token_i.slot && !prev_token.slot) begin
          check(token_i.channel == prev_token.channel + 1'b1, "slots out of order");
        end
        prev_checked = 1;
      end
      prev_token = token_i;
    end
  end

endmodule
