// markers of channel 0 against the epoch number, pair, offset and outlier rules

task automatic expect_phase(input string what, input ref_update_t released,
                            input longint offset_ticks);
  u_check.check(released.phase_err == PhaseErrW'(offset_ticks), $sformatf(
                "%s: phase %0d, %0d expected", what, released.phase_err, offset_ticks));
  u_check.check(released.offset == step_of(offset_ticks), $sformatf(
                "%s: offset %0d s %0d ns 0x%012h, %0d ns expected",
                what,
                $signed(
                    released.offset.sec
                ),
                released.offset.ns,
                released.offset.frac,
                offset_ticks / TicksPerNs
                ));
  u_check.check(!released.jam_ok, $sformatf("%s: no jam request after the jam", what));
endtask

task automatic case_markers_1ms();
  localparam longint P = 1_000_000;
  localparam longint S = 100;
  longint start_offset;
  longint residual;
  longint far;
  longint moved;
  int lost;
  ref_update_t released;

  start(P);
  start_offset = 1234 * TicksPerNs + TicksPerNs / 2;

  // before the jam the index is the epoch number when 1024 P reaches a second
  expect_marker("index 1000 before the jam", 0, S, 1000, 1'b0, master_ticks(S, 1000, P
                ) + start_offset, outcome(1, 0, 0), released);
  expect_marker("epoch 10", 0, S, 10, 1'b0, master_ticks(S, 10, P) + start_offset, outcome(0, 0, 0),
                released);
  expect_marker("epoch 12 after epoch 10", 0, S, 12, 1'b0, master_ticks(S, 12, P) + start_offset,
                outcome(0, 0, 0), released);
  expect_marker("epoch 13, spacing 150 ns over the period", 0, S, 13, 1'b0, master_ticks(S, 13, P
                ) + start_offset + 150 * TicksPerNs, outcome(0, 0, 0), released);
  expect_marker("epoch 999", 0, S, 999, 1'b0, master_ticks(S, 999, P) + start_offset, outcome(
                0, 0, 0), released);
  expect_marker("epoch 0 of the next second without its flag", 0, S + 1, 0, 1'b0, master_ticks(
                S + 1, 0, P) + start_offset, outcome(0, 0, 0), released);
  u_check.check(switch_count == 0 && !ref_live, "no reference before an agreeing pair");

  // an agreeing pair across the second asks for the jam
  expect_marker("epoch 999 again", 0, S + 1, 999, 1'b0, master_ticks(S + 1, 999, P) + start_offset,
                outcome(0, 0, 0), released);
  expect_marker("start of second after epoch 999", 0, S + 2, 0, 1'b1, master_ticks(S + 2, 0, P
                ) + start_offset, outcome(0, 0, 1), released);
  u_check.check(released.jam_ok, "the pair asks for the jam");
  u_check.check(released.offset == step_of(start_offset), $sformatf(
                "jam offset %0d ns, %0d ns expected", released.offset.ns, start_offset / TicksPerNs
                ));
  u_check.check(ref_live && ref_channel == 0 && switch_count == 1,
                "channel 0 becomes the reference with the jam request");
  play_jam();

  // after the jam every accepted marker of the reference reaches the loop
  residual = 2 * TicksPerNs + TicksPerNs / 4;
  expect_marker("first marker after the jam", 0, S + 3, 10, 1'b0, master_ticks(S + 3, 10, P
                ) + residual, outcome(0, 0, 1), released);
  u_check.check(eligible[0], "channel 0 eligible once its average is seeded");
  expect_marker("second marker after the jam", 0, S + 3, 11, 1'b0, master_ticks(S + 3, 11, P
                ) + residual, outcome(0, 0, 1), released);
  expect_phase("second marker after the jam", released, residual);

  // numbers outside the second are dropped, a ToA beyond half a period is counted only
  expect_marker("epoch number 1054", 0, S + 3, 30, 1'b0, master_ticks(S + 3, 30 + 1024, P
                ) + residual, outcome(1, 0, 0), released);
  expect_marker("ToA two seconds after the timecode", 0, S + 3, 500, 1'b0, master_ticks(
                S + 5, 500, P) + residual, outcome(1, 0, 0), released);
  expect_marker("ToA 0.6 periods late", 0, S + 3, 40, 1'b0, master_ticks(S + 3, 40, P
                ) + residual + 3 * P * TicksPerNs / 5, outcome(1, 1, 0), released);
  expect_marker("on time after the late one", 0, S + 3, 41, 1'b0, master_ticks(S + 3, 41, P
                ) + residual, outcome(0, 0, 1), released);
  expect_phase("on time after the late one", released, residual);

  // three outliers and a good marker, then four outliers, the last of which reseeds
  far = residual + 500 * TicksPerNs;
  for (int k = 0; k < 3; k++) begin
    expect_marker($sformatf("outlier %0d of three", k + 1), 0, S + 4, 100 + k, 1'b0, master_ticks(
                  S + 4, 100 + k, P) + far, outcome(0, 1, 0), released);
  end
  expect_marker("good marker after three outliers", 0, S + 4, 103, 1'b0, master_ticks(S + 4, 103, P
                ) + residual, outcome(0, 0, 1), released);
  expect_phase("good marker after three outliers", released, residual);
  for (int k = 0; k < 4; k++) begin
    expect_marker($sformatf("outlier %0d of four", k + 1), 0, S + 4, 110 + k, 1'b0, master_ticks(
                  S + 4, 110 + k, P) + far, outcome(0, 1, 0), released);
  end
  expect_marker("marker at the reseeded average", 0, S + 4, 114, 1'b0, master_ticks(S + 4, 114, P
                ) + far, outcome(0, 0, 1), released);
  expect_phase("marker at the reseeded average", released, far);

  // a second jam clears the average, so a distant phase seeds it anew
  play_jam();
  moved = residual - 5000 * TicksPerNs;
  expect_marker("first marker after a second jam", 0, S + 5, 200, 1'b0, master_ticks(S + 5, 200, P
                ) + moved, outcome(0, 0, 1), released);
  expect_phase("first marker after a second jam", released, moved);

  // a software load drops the reference and the pair history, and the loop jams again
  expect_marker("epoch 300 before the load", 0, S + 6, 300, 1'b0, master_ticks(S + 6, 300, P
                ) + moved, outcome(0, 0, 1), released);
  expect_phase("epoch 300 before the load", released, moved);
  @(negedge clk);
  jammed = 1'b0;
  pulse(time_load);
  u_check.check(!ref_live, "no reference after the load");
  expect_marker("epoch 301 after the load", 0, S + 6, 301, 1'b0, master_ticks(S + 6, 301, P
                ) + moved, outcome(0, 0, 0), released);
  expect_marker("epoch 302 after the load", 0, S + 6, 302, 1'b0, master_ticks(S + 6, 302, P
                ) + moved, outcome(0, 0, 1), released);
  u_check.check(released.jam_ok, "the first pair after the load asks for the jam");
  u_check.check(released.offset == step_of(moved), "jam offset after the load");
  play_jam();

  // a new generation loses the reference and clears its average
  expect_marker("epoch 10 after the third jam", 0, S + 7, 10, 1'b0, master_ticks(S + 7, 10, P
                ) + residual, outcome(0, 0, 1), released);
  expect_marker("epoch 11 after the third jam", 0, S + 7, 11, 1'b0, master_ticks(S + 7, 11, P
                ) + residual, outcome(0, 0, 1), released);
  expect_phase("epoch 11 after the third jam", released, residual);
  lost = lost_count;
  @(negedge clk);
  gen[0] = gen[0] + 1'b1;
  repeat (Spacing) @(posedge clk);
  u_check.check(lost_count == lost + 1 && !ref_live, "the new generation loses the reference");
  expect_marker("first marker of the new generation", 0, S + 7, 12, 1'b0, master_ticks(S + 7, 12, P
                ) + far, outcome(0, 0, -1), released);
  expect_marker("second marker of the new generation", 0, S + 7, 13, 1'b0, master_ticks(S + 7, 13, P
                ) + far, outcome(0, 0, -1), released);
  expect_marker("third marker of the new generation", 0, S + 7, 14, 1'b0, master_ticks(S + 7, 14, P
                ) + far, outcome(0, 0, 1), released);
  u_check.check(ref_live && ref_channel == 0, "channel 0 taken back as the reference");
endtask

task automatic case_markers_50us();
  localparam longint P = 50_000;
  localparam longint S = 7;
  longint start_offset;
  longint residual;
  ref_update_t released;

  start(P);
  start_offset = -(3210 * TicksPerNs + TicksPerNs / 8);

  // with more than 1024 epochs a second only the start of the second is numbered
  expect_marker("epoch 100", 0, S, 100, 1'b0, master_ticks(S, 100, P) + start_offset, outcome(
                0, 0, 0), released);
  expect_marker("epoch 101", 0, S, 101, 1'b0, master_ticks(S, 101, P) + start_offset, outcome(
                0, 0, 0), released);
  expect_marker("start of second with index 5", 0, S, 5, 1'b1, master_ticks(S, 5, P) + start_offset,
                outcome(1, 0, 0), released);
  expect_marker("epoch 19999", 0, S, 19999 % 1024, 1'b0, master_ticks(S, 19999, P) + start_offset,
                outcome(0, 0, 0), released);

  // a new generation clears the pair history
  @(negedge clk);
  gen[0] = gen[0] + 1'b1;
  repeat (Spacing) @(posedge clk);
  expect_marker("start of second after a new generation", 0, S + 1, 0, 1'b1, master_ticks(
                S + 1, 0, P) + start_offset, outcome(0, 0, 0), released);
  expect_marker("epoch 19999 again", 0, S + 1, 19999 % 1024, 1'b0, master_ticks(S + 1, 19999, P
                ) + start_offset, outcome(0, 0, 0), released);
  expect_marker("start of second after epoch 19999", 0, S + 2, 0, 1'b1, master_ticks(S + 2, 0, P
                ) + start_offset, outcome(0, 0, 1), released);
  u_check.check(released.jam_ok, "the pair at the second asks for the jam");
  u_check.check(released.offset == step_of(start_offset), $sformatf(
                "jam offset %0d s %0d ns, %0d ns expected",
                $signed(
                    released.offset.sec
                ),
                released.offset.ns,
                start_offset / TicksPerNs
                ));
  play_jam();

  // after the jam the number is the one nearest the ToA with the index modulo 1024
  residual = 7 * TicksPerNs + TicksPerNs / 2;
  expect_marker("epoch 5000", 0, S + 3, 5000 % 1024, 1'b0, master_ticks(S + 3, 5000, P) + residual,
                outcome(0, 0, 1), released);
  expect_marker("epoch 5001", 0, S + 3, 5001 % 1024, 1'b0, master_ticks(S + 3, 5001, P) + residual,
                outcome(0, 0, 1), released);
  expect_phase("epoch 5001", released, residual);
  expect_marker("epoch 19999 after the jam", 0, S + 3, 19999 % 1024, 1'b0, master_ticks(
                S + 3, 19999, P) + residual, outcome(0, 0, 1), released);
  expect_phase("epoch 19999 after the jam", released, residual);
  expect_marker("epoch number 20000", 0, S + 3, 20000 % 1024, 1'b0, master_ticks(S + 3, 20000, P
                ) + residual, outcome(1, 0, 0), released);
  expect_marker("epoch number -1", 0, S + 3, 1023, 1'b0, master_ticks(S + 3, -1, P) + residual,
                outcome(1, 0, 0), released);
  expect_marker("epoch 7000, 0.4 periods late", 0, S + 3, 7000 % 1024, 1'b0, master_ticks(
                S + 3, 7000, P) + residual + 2 * P * TicksPerNs / 5, outcome(0, 1, 0), released);
endtask

task automatic case_markers();
  case_markers_1ms();
  case_markers_50us();
endtask

// before the jam a start-of-second marker with a nonzero index is dropped and counted
task automatic case_sos_index();
  localparam longint P = 1_000_000;
  localparam longint S = 100;
  longint start_offset;
  ref_update_t released;

  start(P);
  start_offset = 1234 * TicksPerNs + TicksPerNs / 2;
  expect_marker("start of second with index 3", 0, S, 3, 1'b1, master_ticks(S, 3, P) + start_offset,
                outcome(1, 0, 0), released);
  expect_marker("epoch 4 after it", 0, S, 4, 1'b0, master_ticks(S, 4, P) + start_offset, outcome(
                0, 0, 0), released);
endtask

// channel 0 with its equalizer at a higher priority than channel 1, whose equalizer is off
localparam longint EqPeriod = 1_000_000;
localparam longint EqSec = 100;

task automatic eq_start(input bit on, input bit settled);
  start(EqPeriod);
  cfg.buildout_step = 32'h0;
  chan_cfg[1].enable = 1'b1;
  chan_cfg[0].priority_level = 4'd2;
  eq_state[0].on = on;
  eq_state[0].settled = settled;
  record_eq[0] = eq_state[0];
  repeat (Spacing) @(posedge clk);
endtask

// the channel settles, and its next records are detected after that
task automatic eq_settle(input int channel);
  @(negedge clk);
  eq_state[channel].settled = 1'b1;
  record_eq[channel] = eq_state[channel];
endtask

// an agreeing pair of the channel before the jam, then the jam
task automatic eq_jam(input int channel, input int index);
  longint start_offset;
  ref_update_t released;
  start_offset = 1234 * TicksPerNs + TicksPerNs / 2;
  expect_marker("first of the pair before the jam", channel, EqSec, index, 1'b0, master_ticks(
                EqSec, index, EqPeriod) + start_offset, outcome(0, 0, 0), released);
  expect_marker("second of the pair before the jam", channel, EqSec, index + 1, 1'b0, master_ticks(
                EqSec, index + 1, EqPeriod) + start_offset, outcome(0, 0, 1), released);
  u_check.check(released.jam_ok && ref_live && ref_channel == channel_t'(channel), $sformatf(
                "channel %0d asks for the jam and becomes the reference", channel));
  play_jam();
endtask

// one equalizer change, with the state it leaves, and the reference one cycle later
task automatic eq_change_pulse(input int channel, input bit on, input bit settled,
                               input bit drops, input bit follow_record = 1'b1);
  int lost;
  bit live_before;
  lost = lost_count;
  live_before = ref_live;
  @(negedge clk);
  eq_state[channel].on = on;
  eq_state[channel].settled = settled;
  if (follow_record) record_eq[channel] = eq_state[channel];
  eq_change[channel] = 1'b1;
  @(negedge clk);
  eq_change[channel] = 1'b0;
  if (drops) begin
    u_check.check(live_before && !ref_live && ref_lost, $sformatf(
                  "change on channel %0d: live %0d lost %0d one cycle later", channel, ref_live,
                  ref_lost));
  end
  repeat (Spacing) @(posedge clk);
  if (drops) begin
    u_check.check(lost_count == lost + 1, $sformatf(
                  "change on channel %0d: %0d loss pulses", channel, lost_count - lost));
  end else begin
    u_check.check(ref_live == live_before && lost_count == lost, $sformatf(
                  "change on channel %0d leaves the reference as it was", channel));
  end
endtask

// the marker after the first outcome of an update, its phase and the build-out it leaves
task automatic expect_used(input string what, input int channel, input int index,
                           input longint phase_ticks, input longint offset_ticks,
                           input longint buildout_ticks);
  ref_update_t released;
  expect_marker(what, channel, EqSec + 3, index, 1'b0, master_ticks(EqSec + 3, index, EqPeriod
                ) + offset_ticks, outcome(0, 0, 1), released);
  u_check.check(released.phase_err == PhaseErrW'(phase_ticks), $sformatf(
                "%s: phase %0d, %0d expected", what, released.phase_err, phase_ticks));
  u_check.check(buildout == PhaseErrW'(buildout_ticks), $sformatf(
                "%s: build-out %0d, %0d expected", what, buildout, buildout_ticks));
endtask

task automatic expect_unused(input string what, input int channel, input int index,
                             input longint offset_ticks);
  ref_update_t released;
  expect_marker(what, channel, EqSec + 3, index, 1'b0, master_ticks(EqSec + 3, index, EqPeriod
                ) + offset_ticks, outcome(0, 0, 0), released);
endtask

// channel 0 on and unsettled is never taken, before or after the jam, until it settles
task automatic case_eq_unsettled();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  ref_update_t released;

  eq_start(1'b1, 1'b0);
  expect_marker("unsettled marker before the jam", 0, EqSec, 10, 1'b0, master_ticks(
                EqSec, 10, EqPeriod) + 1234 * TicksPerNs, outcome(0, 0, 0), released);
  expect_marker("unsettled pair before the jam", 0, EqSec, 11, 1'b0, master_ticks(
                EqSec, 11, EqPeriod) + 1234 * TicksPerNs, outcome(0, 0, 0), released);
  u_check.check(!ref_live && switch_count == 0, "an unsettled pair asks for no jam");

  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  for (int k = 0; k < 4; k++) begin
    expect_unused($sformatf("unsettled channel 0, marker %0d", k), 0, 31 + 2 * k, Residual0);
    expect_used($sformatf("channel 1 beside it, marker %0d", k), 1, 32 + 2 * k, Residual1,
                Residual1, 0);
    u_check.check(!eligible[0] && eligible[1] && ref_channel == 1 && switch_count == 1,
                  "unsettled channel 0 is not eligible and not taken");
  end

  // changes of an equalizer that is off before and after leave its channel alone
  eq_change_pulse(1, 1'b0, 1'b0, 1'b0);
  expect_used("channel 1 after a change with its equalizer off", 1, 40, Residual1, Residual1, 0);

  // once settled, channel 0 wins on priority through the build-out
  eq_settle(0);
  expect_unused("channel 0 settled", 0, 41, Residual0);
  u_check.check(eligible[0] && ref_channel == 0 && switch_count == 2,
                "settled channel 0 is eligible and taken");
  expect_used("first marker of channel 0", 0, 42, Residual1, Residual0, Residual0 - Residual1);
endtask

// the reference's change, holdover, and the same channel resumed with its build-out
task automatic case_eq_resume();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;
  int switches;

  eq_start(1'b1, 1'b1);
  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  expect_unused("channel 0 seeds its average and is taken", 0, 31, Residual0);
  u_check.check(ref_channel == 0 && switch_count == 2, "settled channel 0 taken on priority");
  expect_used("first marker of channel 0", 0, 32, Residual1, Residual0, Residual0 - Residual1);
  expect_used("second marker of channel 0", 0, 33, Residual1, Residual0, Residual0 - Residual1);

  // channel 1 may no longer be taken, so nothing else competes
  @(negedge clk);
  cfg.ref_enable[1] = 1'b0;
  repeat (Spacing) @(posedge clk);

  eq_change_pulse(0, 1'b1, 1'b0, 1'b1);
  switches = switch_count;
  for (int k = 0; k < 3; k++) begin
    expect_unused($sformatf("channel 0 unsettled in holdover, marker %0d", k), 0, 34 + k,
                  Residual0 + Bias);
    u_check.check(!ref_live && !eligible[0], "no reference while channel 0 settles");
  end
  u_check.check(buildout == PhaseErrW'(Residual0 - Residual1), "build-out kept in holdover");

  eq_settle(0);
  expect_unused("channel 0 settled again", 0, 37, Residual0 + Bias);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 1,
                "channel 0 resumed once settled");
  expect_used("first marker after the resumption", 0, 38, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
  expect_used("second marker after the resumption", 0, 39, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
endtask

// another channel taken in holdover by the usual rules ends the resumption
task automatic case_eq_other();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;
  int switches;

  eq_start(1'b1, 1'b1);
  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  expect_unused("channel 0 seeds its average and is taken", 0, 31, Residual0);
  expect_used("first marker of channel 0", 0, 32, Residual1, Residual0, Residual0 - Residual1);

  eq_change_pulse(0, 1'b1, 1'b0, 1'b1);
  switches = switch_count;
  expect_unused("channel 0 unsettled in holdover", 0, 33, Residual0 + Bias);
  u_check.check(ref_live && ref_channel == 1 && switch_count == switches + 1,
                "channel 1 taken at the end of the next record in holdover");
  expect_used("channel 1 through the build-out", 1, 35, Residual1, Residual1, 0);

  // settled again, channel 0 wins on priority and goes through the build-out
  eq_settle(0);
  expect_unused("channel 0 settled again", 0, 36, Residual0 + Bias);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 2,
                "channel 0 taken back on priority");
  expect_used("channel 0 through the build-out", 0, 37, Residual1, Residual0 + Bias,
              Residual0 + Bias - Residual1);
endtask

// a loop jam while the changed reference waits ends the wait
task automatic case_eq_jam();
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;

  eq_start(1'b1, 1'b1);
  @(negedge clk);
  cfg.ref_enable[1] = 1'b0;
  eq_jam(0, 20);
  expect_used("channel 0 after the jam", 0, 30, Residual0, Residual0, 0);
  expect_used("channel 0 again", 0, 31, Residual0, Residual0, 0);

  eq_change_pulse(0, 1'b1, 1'b0, 1'b1);
  play_jam();
  eq_settle(0);
  expect_unused("channel 0 settled after the jam", 0, 32, Residual0 + Bias);
  u_check.check(ref_live && ref_channel == 0, "channel 0 taken after the jam");
  expect_used("channel 0 through the build-out", 0, 33, Residual0, Residual0 + Bias, Bias);
endtask

// channel 0 resumed by the ranking after channel 1's record; its own record that follows was
// detected before the settle and must not steer the loop, the next one must
task automatic case_eq_record();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;
  int switches;

  eq_start(1'b1, 1'b1);
  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  expect_unused("channel 0 seeds its average and is taken", 0, 31, Residual0);
  expect_used("first marker of channel 0", 0, 32, Residual1, Residual0, Residual0 - Residual1);
  @(negedge clk);
  cfg.ref_enable[1] = 1'b0;
  repeat (Spacing) @(posedge clk);

  eq_change_pulse(0, 1'b1, 1'b0, 1'b1);
  switches = switch_count;
  expect_unused("channel 0 unsettled in holdover", 0, 33, Residual0 + Bias);
  u_check.check(!ref_live, "no reference while channel 0 settles");

  // settled, while the record in flight still says unsettled
  @(negedge clk);
  eq_state[0].settled = 1'b1;
  expect_unused("channel 1's record after the settle", 1, 33, Residual1);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 1, $sformatf(
                "channel 0 resumed at the ranking after channel 1's record (live %0d on %0d)",
                ref_live, ref_channel));
  expect_unused("channel 0's marker detected before the settle", 0, 34, Residual0 + Bias);
  u_check.check(buildout == PhaseErrW'(Residual0 - Residual1),
                "build-out kept after the unsettled marker");

  record_eq[0] = eq_state[0];
  expect_used("channel 0's first settled marker", 0, 35, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
  expect_used("channel 0's next settled marker", 0, 36, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 1,
                "channel 0 kept as the reference");
endtask

// a record detected before a switch-on that settles at once still carries the equalizer off;
// the channel's equalizer is on, so the marker is not used
task automatic case_eq_record_off();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;
  int switches;

  eq_start(1'b0, 1'b0);
  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  expect_unused("channel 0 seeds its average and is taken", 0, 31, Residual0);
  expect_used("first marker of channel 0", 0, 32, Residual1, Residual0, Residual0 - Residual1);
  @(negedge clk);
  cfg.ref_enable[1] = 1'b0;
  repeat (Spacing) @(posedge clk);

  // switched on with a settle threshold of zero, so settled at once
  eq_change_pulse(0, 1'b1, 1'b1, 1'b1, 1'b0);
  switches = switch_count;
  expect_unused("channel 1's record after the switch-on", 1, 33, Residual1);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 1, $sformatf(
                "channel 0 resumed at the ranking after channel 1's record (live %0d on %0d)",
                ref_live, ref_channel));
  expect_unused("channel 0's marker detected with the equalizer off", 0, 34, Residual0 + Bias);
  record_eq[0] = eq_state[0];
  expect_used("channel 0's first settled marker", 0, 35, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
endtask

// the start of a track restarts the count: holdover at once, the record in flight with its
// settled bit is not used, and the same channel is resumed without build-out once settled
task automatic case_eq_track_start();
  localparam longint Residual1 = 2 * TicksPerNs;
  localparam longint Residual0 = 40 * TicksPerNs;
  localparam longint Bias = 5 * TicksPerNs;
  int switches;

  eq_start(1'b1, 1'b1);
  eq_jam(1, 20);
  expect_used("channel 1 after the jam", 1, 30, Residual1, Residual1, 0);
  expect_unused("channel 0 seeds its average and is taken", 0, 31, Residual0);
  expect_used("first marker of channel 0", 0, 32, Residual1, Residual0, Residual0 - Residual1);
  @(negedge clk);
  cfg.ref_enable[1] = 1'b0;
  repeat (Spacing) @(posedge clk);

  // the record detected before the track start still says settled
  eq_change_pulse(0, 1'b1, 1'b0, 1'b1, 1'b0);
  switches = switch_count;
  expect_unused("channel 0's record detected before the track start", 0, 33, Residual0 + Bias);
  u_check.check(!ref_live && !eligible[0], "no reference after the track start");
  record_eq[0] = eq_state[0];
  for (int k = 0; k < 2; k++) begin
    expect_unused($sformatf("channel 0 unsettled after the track start, marker %0d", k), 0,
                  34 + k, Residual0 + Bias);
    expect_unused($sformatf("channel 1 beside it, marker %0d", k), 1, 34 + k, Residual1);
    u_check.check(!ref_live && !eligible[0], "no reference while channel 0 settles");
  end
  u_check.check(buildout == PhaseErrW'(Residual0 - Residual1), "build-out kept in holdover");

  eq_settle(0);
  expect_unused("channel 0 settled again", 0, 36, Residual0 + Bias);
  u_check.check(ref_live && ref_channel == 0 && switch_count == switches + 1,
                "channel 0 resumed once settled");
  expect_used("first marker after the resumption", 0, 37, Residual1 + Bias, Residual0 + Bias,
              Residual0 - Residual1);
endtask

// a marker whose update is due in the cycle of a pulse on line, which drops it
task automatic pulse_at_release(input string what, input int index, input longint offset_ticks,
                                ref logic line);
  int updates_before;
  updates_before = updates.size();
  send(0, EqSec, index, 1'b0, master_ticks(EqSec, index, EqPeriod) + offset_ticks);
  repeat (RefLatency - 2) @(negedge clk);
  line = 1'b1;
  @(negedge clk);
  line   = 1'b0;
  jammed = 1'b0;
  repeat (Spacing) @(posedge clk);
  u_check.check(updates.size() == updates_before, $sformatf(
                "%s: %0d updates released, none expected", what, updates.size() - updates_before));
  u_check.check(!ref_live, $sformatf("%s: no reference after the pulse", what));
endtask

// a software load or soft reset in the cycle of a held update's release, before and after the jam
task automatic case_release_pulse();
  localparam longint Offset = 1234 * TicksPerNs + TicksPerNs / 2;
  localparam longint Residual = 3 * TicksPerNs;
  ref_update_t released;

  start(EqPeriod);
  expect_marker("first of a pair", 0, EqSec, 10, 1'b0, master_ticks(EqSec, 10, EqPeriod) + Offset,
                outcome(0, 0, 0), released);
  pulse_at_release("jam request at a software load", 11, Offset, time_load);
  expect_marker("first of a pair after the load", 0, EqSec, 12, 1'b0, master_ticks(
                EqSec, 12, EqPeriod) + Offset, outcome(0, 0, 0), released);
  pulse_at_release("jam request at a soft reset", 13, Offset, soft_rst);

  for (int k = 0; k < 2; k++) begin
    eq_jam(0, 20 + 10 * k);
    expect_marker("first marker after the jam", 0, EqSec, 22 + 10 * k, 1'b0, master_ticks(
                  EqSec, 22 + 10 * k, EqPeriod) + Residual, outcome(0, 0, 1), released);
    if (k == 0) pulse_at_release("loop update at a software load", 23, Residual, time_load);
    else pulse_at_release("loop update at a soft reset", 33, Residual, soft_rst);
  end
endtask

// every channel enabled at one priority, and a build-out that does not ramp
task automatic held_start();
  start(EqPeriod);
  cfg.buildout_step = 32'h0;
  for (int c = 1; c < NumChannels; c++) chan_cfg[c].enable = 1'b1;
  repeat (Spacing) @(posedge clk);
endtask

// the channels' first markers after a jam on channel 0, which seed their averages
task automatic held_seed(input longint residual[NumChannels]);
  eq_jam(0, 20);
  expect_used("channel 0 after the jam", 0, 30, residual[0], residual[0], 0);
  for (int c = 1; c < NumChannels; c++) begin
    if (chan_cfg[c].enable) begin
      expect_unused($sformatf("channel %0d seeds its average", c), c, 30, residual[c]);
    end
  end
  for (int c = 0; c < NumChannels; c++) begin
    u_check.check(eligible[c] == chan_cfg[c].enable, $sformatf(
                  "channel %0d eligible %0d", c, eligible[c]));
  end
  u_check.check(ref_live && ref_channel == 0, "channel 0 the reference");
endtask

// the updates released since first, each its record's channel exactly RefLatency after it
task automatic expect_released(input string what, input int first, input int channels[$],
                               input longint release_cycles[$], input longint phase_ticks);
  u_check.check(
      updates.size() - first == channels.size(), $sformatf(
      "%s: %0d updates released, %0d expected", what, updates.size() - first, channels.size()));
  for (int k = 0; k < channels.size() && first + k < updates.size(); k++) begin
    u_check.check(updates[first+k].channel == channel_t'(channels[k]), $sformatf(
                  "%s: update %0d names channel %0d, %0d expected",
                  what,
                  k,
                  updates[first+k].channel,
                  channels[k]
                  ));
    u_check.check(update_cycles[first+k] == release_cycles[k], $sformatf(
                  "%s: update %0d released in cycle %0d, %0d expected",
                  what,
                  k,
                  update_cycles[first+k],
                  release_cycles[k]
                  ));
    u_check.check(
        updates[first+k].phase_err == PhaseErrW'(phase_ticks), $sformatf(
        "%s: update %0d phase %0d, %0d expected", what, k, updates[first+k].phase_err, phase_ticks
        ));
  end
endtask

task automatic expect_held(input string what, input int first, input int channels[$],
                           input longint sent[$], input longint phase_ticks);
  longint release_cycles[$];

  foreach (sent[k]) release_cycles.push_back(sent[k] + RefLatency);
  expect_released(what, first, channels, release_cycles, phase_ticks);
endtask

localparam longint HeldResidual[NumChannels] = '{40 * TicksPerNs, 2 * TicksPerNs, 10 * TicksPerNs};

function automatic longint held_toa(input int channel, input int index);
  return master_ticks(EqSec + 3, index, EqPeriod) + HeldResidual[channel];
endfunction

// a switch at the end of the reference's record while its update is held: the new reference's
// record 300 cycles later gives its own update, and the held one is released as well
task automatic case_held_switch();
  int first;
  longint sent[$];

  held_start();
  chan_cfg[2].enable = 1'b0;
  held_seed(HeldResidual);
  @(negedge clk);
  chan_cfg[1].priority_level = 4'd2;

  first = updates.size();
  send(0, EqSec + 3, 31, 1'b0, held_toa(0, 31));
  sent.push_back(record_cycles[$]);
  repeat (300) @(posedge clk);
  send(1, EqSec + 3, 31, 1'b0, held_toa(1, 31));
  sent.push_back(record_cycles[$]);
  repeat (RefLatency + Spacing) @(posedge clk);
  u_check.check(ref_live && ref_channel == 1, "channel 1 taken on priority");
  expect_held("switch with an update held", first, '{0, 1}, sent, HeldResidual[0]);
  u_check.check(buildout == PhaseErrW'(HeldResidual[1] - HeldResidual[0]), $sformatf(
                "build-out %0d after the switch", buildout));
  expect_used("channel 1 after the switch", 1, 32, HeldResidual[0], HeldResidual[1],
              HeldResidual[1] - HeldResidual[0]);
endtask

// the reference lost 212 cycles after its record, another channel's record takes channel 1,
// and channel 1's record within 1024 cycles of the lost one's gives an update as well
task automatic case_held_loss();
  int first;
  int lost;
  longint sent[$];

  held_start();
  held_seed(HeldResidual);
  @(negedge clk);
  cfg.ref_enable[2] = 1'b0;
  lost = lost_count;

  first = updates.size();
  send(0, EqSec + 3, 31, 1'b0, held_toa(0, 31));
  sent.push_back(record_cycles[$]);
  repeat (211) @(negedge clk);
  cfg.ref_enable[0] = 1'b0;
  repeat (40) @(posedge clk);
  u_check.check(!ref_live && lost_count == lost + 1, "channel 0 lost when it may not be taken");
  send(2, EqSec + 3, 31, 1'b0, held_toa(2, 31));
  repeat (250) @(posedge clk);
  u_check.check(ref_live && ref_channel == 1, "channel 1 taken at channel 2's record");
  send(1, EqSec + 3, 31, 1'b0, held_toa(1, 31));
  sent.push_back(record_cycles[$]);
  repeat (RefLatency + Spacing) @(posedge clk);
  expect_held("loss with an update held", first, '{0, 1}, sent, HeldResidual[0]);
  u_check.check(buildout == PhaseErrW'(HeldResidual[1] - HeldResidual[0]), $sformatf(
                "build-out %0d after the loss", buildout));
endtask

// records of channels 0, 2 and 1 within a few cycles are served in channel order, and two
// switches make channel 1's update held ahead of channel 2's, which is due first
function automatic longint max_cycle(input longint a, input longint b);
  return (a > b) ? a : b;
endfunction

task automatic case_held_order();
  int first;
  longint sent[NumChannels];
  longint due[$];

  held_start();
  held_seed(HeldResidual);
  @(negedge clk);
  chan_cfg[1].priority_level = 4'd2;

  first = updates.size();
  send(0, EqSec + 3, 31, 1'b0, held_toa(0, 31));
  sent[0] = record_cycles[$];
  send(2, EqSec + 3, 31, 1'b0, held_toa(2, 31));
  sent[2] = record_cycles[$];
  send(1, EqSec + 3, 31, 1'b0, held_toa(1, 31));
  sent[1] = record_cycles[$];
  wait (ref_channel == 1);
  @(negedge clk);
  chan_cfg[2].priority_level = 4'd3;
  repeat (RefLatency + Spacing) @(posedge clk);
  u_check.check(ref_live && ref_channel == 2 && switch_count == 3, $sformatf(
                "channel 2 taken after channel 1 (%0d switches)", switch_count));
  // records are served in channel order, and an update due within the loop's spacing of the
  // one held before it waits for that spacing
  due = '{sent[0] + RefLatency};
  due.push_back(max_cycle(sent[1] + RefLatency, due[0] + LoopUpdateSpacing));
  due.push_back(max_cycle(sent[2] + RefLatency, due[1] + LoopUpdateSpacing));
  expect_released("updates held out of due order", first, '{0, 1, 2}, due, HeldResidual[0]);
endtask
