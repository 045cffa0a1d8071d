// one channel held off until the loop has jammed on the other, then given the higher priority
task automatic late_channel_run(input int unsigned first, input int unsigned late,
                                input real late_esn0_db, input real first_esn0_db);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit switched;
  longint switch_cycle;

  setup_time_run(5.0e6, 250, 19_994, 1.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  reg_write(chan_reg(late, ChanCtrl), 32'h0);
  reg_write(chan_reg(first, ChanRoute), (chan_route_value(first) & ~32'h0F00_0000) | (32'h1 << 24));
  reg_write(chan_reg(late, ChanRoute), (chan_route_value(late) & ~32'h0F00_0000) | (32'h3 << 24));
  commit_now();
  carrier[first].set_esn0(first_esn0_db, tx.noise_sigma);
  carrier[late].set_esn0(late_esn0_db, tx.noise_sigma);

  wait_jam_and_track(first);
  take_interrupts(status);
  reg_write(chan_reg(late, ChanCtrl), 32'h1);

  // the late channel needs lock, a full CRC window and a seeded average first
  switched = 1'b0;
  switch_cycle = -1;
  while (!switched && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(70)) begin
    wait_cycles(2000);
    read_status(loop_state, ref_valid, ref_channel, valid);
    switched = ref_valid && ref_channel == late;
    if (switched) switch_cycle = cycle;
  end
  show_selector("after the late channel's enable");
  take_interrupts(status);
  check(switched, $sformatf(
        "channel %0d of higher priority became the reference (reference %0b on %0d)", late,
        ref_valid, ref_channel));
  check(status[IntRefSwitch], $sformatf("switch flagged (status 0x%08h)", status));
  if (switched) begin
    $display("reference moved to channel %0d at epoch %0d", late,
             carrier[0].epoch_at_tb_ns(real'(switch_cycle) * NominalNs));
  end

  // it stays the reference while both remain eligible
  wait_tb_ns(real'(cycle) * NominalNs + 500_000.0);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == late && loop_state == LoopTrack, $sformatf(
        "channel %0d still tracked (state %0d, reference %0b on %0d)", late, loop_state,
        ref_valid, ref_channel));
endtask

task automatic run_kill_case(input string name);
  case (name)
    // equal Es/N0, the later channel in scan order has the higher priority
    "priority_up": late_channel_run(0, 1, 20.0, 20.0);
    // the reference has the better Es/N0 but the lower priority
    "priority_over_esn0": late_channel_run(1, 0, 20.0, 26.0);
    default: begin
      failed++;
      $error("unknown case %s", name);
    end
  endcase
endtask
