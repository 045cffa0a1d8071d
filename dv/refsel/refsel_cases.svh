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
