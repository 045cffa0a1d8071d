// receiver set-up for the small build: one input, channel 0 on bin 3 and
// channel 1 on bin 5, both carrying the same master

localparam logic [31:0] chz_ctrl_running = 32'h0000_1003;
localparam int unsigned ChannelBin[2] = '{3, 5};
localparam real BinSpacingHz = 333.333333e6 / 32.0;
localparam real BinRate = 333.333333e6 / 16.0;
localparam longint unsigned MasterSeconds = 64'd1_700_000_000;
localparam real CableDelayNs[2] = '{200.0, 240.0};
localparam int unsigned SyncThresh = 'h999A;
localparam int unsigned FlyWindow = 4;
localparam int unsigned MissLimit = 3;

real symbol_rate = 5.0e6;
int unsigned epoch_len = 250;
// ns of local time per ns of the carrier models' time, which is cycles times 3 ns
real time_scale = 1.0;
real start_esn0_db = 20.0;
logic [WinCoefW-1:0] prototype[ProtoTaps];

function automatic logic [31:0] period_ns_value();
  return 32'(longint'(real'(epoch_len) * 1.0e9 / symbol_rate * time_scale));
endfunction

function automatic logic [31:0] chan_route_value(int unsigned c);
  return (32'(c == 0 ? 2 : 1) << 24) | 32'h0001_0000 | (32'(ChannelBin[c]) << 8);
endfunction

// half-symbol interval in bin samples, unsigned Q4.20
function automatic logic [31:0] interval_value();
  return 32'(longint'(BinRate / symbol_rate / 2.0 * (2.0 ** MuW)));
endfunction

// the loop settings the specification recommends for 1.25, 2.5 and 5 MBd, in
// the order tr_kp, tr_ki, cr_kp, cr_ki, cr_kf
typedef logic [15:0] loop_words_t[5];

function automatic loop_words_t loop_words();
  if (symbol_rate < 2.0e6) return '{16'h7471, 16'h2FAC, 16'h6486, 16'h5F68, 16'h6E85};
  if (symbol_rate < 4.0e6) return '{16'h6C71, 16'h27AC, 16'h6486, 16'h6768, 16'h7685};
  return '{16'h6471, 16'h1FAC, 16'h6486, 16'h6768, 16'h7685};
endfunction

task automatic load_window(input int unsigned n);
  $readmemh("dv/chz/cases/prototype.hex", prototype);
  for (int tap = 0; tap < ProtoTaps; tap++) begin
    reg_write(win_coef_reg(n, tap), 32'(signed'(prototype[tap])));
  end
endtask

// matched filter, 17 unique taps of a unit-energy RRC, gain one at 65536
task automatic load_matched_filter(input int unsigned c, input real roll_off);
  real taps[MfTaps];
  real energy;
  real samples_per_symbol;
  samples_per_symbol = BinRate / symbol_rate;
  energy = 0.0;
  for (int i = 0; i < MfTaps; i++) begin
    taps[i] = cbm_tx_carrier::rrc((real'(i) - real'(MfUnique - 1)) / samples_per_symbol,
                                  roll_off);
    energy += taps[i] * taps[i];
  end
  for (int i = 0; i < MfUnique; i++) begin
    reg_write(mf_coef_reg(c, i), 32'(longint'(taps[i] / $sqrt(energy) * 65536.0)));
  end
endtask

// carriers of one master on both bins, started at the epoch the master numbers start_n
task automatic start_signal(input longint unsigned start_n, input real rate_ppm);
  for (int c = 0; c < NumChannels; c++) begin
    carrier[c].symbol_rate = symbol_rate;
    carrier[c].epoch_len = epoch_len;
    carrier[c].alpha = 0.25;
    carrier[c].carrier_hz = BinSpacingHz * ChannelBin[c];
    carrier[c].start_seconds = MasterSeconds;
    carrier[c].start_n = start_n;
    carrier[c].rate_ppm = rate_ppm;
    carrier[c].delay_ns = CableDelayNs[c];
    carrier[c].time_scale = time_scale;
    carrier[c].set_esn0(start_esn0_db, tx.noise_sigma);
  end
  signal_on = 1'b1;
endtask

task automatic start_receiver(input bit configure_channels);
  if (!signal_on) start_signal(0, 0.0);
  load_window(0);
  reg_write(chz_reg(0, ChzCtrl), chz_ctrl_running);
  if (configure_channels) configure_receiver(1'b0);
endtask

task automatic configure_receiver(input bit match_delays);
  loop_words_t words;
  words = loop_words();
  for (int c = 0; c < NumChannels; c++) begin
    reg_write(chan_reg(c, ChanRoute), chan_route_value(c));
    reg_write(chan_reg(c, ChanTune), 32'h0);
    reg_write(chan_reg(c, ChanInterval), interval_value());
    reg_write(chan_reg(c, ChanEpochLen), 32'(epoch_len));
    reg_write(chan_reg(c, ChanEpochPeriod), period_ns_value());
    reg_write(chan_reg(c, ChanTrGain), {words[1], words[0]});
    reg_write(chan_reg(c, ChanCrGain), {words[3], words[2]});
    reg_write(chan_reg(c, ChanCrAid), {16'h0, words[4]});
    reg_write(chan_reg(c, ChanCarLock), {16'h0400, 16'h0800});
    reg_write(chan_reg(c, ChanSymLock), {16'h0400, 16'h0800});
    reg_write(chan_reg(c, ChanSync), {4'h0, 4'(MissLimit), 8'(FlyWindow), 16'(SyncThresh)});
    // the second channel's extra cable delay taken out, so both offsets agree
    reg_write(chan_reg(c, ChanGroupDelay), (match_delays && c == 1) ?
              32'(longint'((CableDelayNs[1] - CableDelayNs[0]) * time_scale * 65536.0)) : 32'h0);
    load_matched_filter(c, 0.25);
  end
  reg_write(RegNcoEpochPeriod, period_ns_value());
  reg_write(RegNcoProgPeriod, period_ns_value());
  commit_now();
  for (int c = 0; c < NumChannels; c++) reg_write(chan_reg(c, ChanCtrl), 32'h1);
endtask
