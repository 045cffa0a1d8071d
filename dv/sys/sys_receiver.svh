// receiver set-up for the small build: one input, channel 0 on bin 3 and
// channel 1 on bin 5, 250-symbol epochs at 5 MBd (50 us)

localparam logic [31:0] chz_ctrl_running = 32'h0000_1003;
localparam int unsigned EpochLen = 250;
localparam real SymbolRate = 5.0e6;
localparam logic [31:0] EpochPeriodNs = 32'd50_000;
localparam int unsigned ChannelBin[2] = '{3, 5};
localparam real BinSpacingHz = 333.333333e6 / 32.0;

logic [WinCoefW-1:0] prototype[ProtoTaps];

function automatic logic [31:0] chan_route_value(int unsigned c);
  return (32'(c == 0 ? 2 : 1) << 24) | 32'h0001_0000 | (32'(ChannelBin[c]) << 8);
endfunction

// half-symbol interval in bin samples, unsigned Q4.20
function automatic logic [31:0] interval_value(real symbol_rate);
  return 32'(longint'((333.333333e6 / 16.0) / symbol_rate / 2.0 * (2.0 ** MuW) + 0.5));
endfunction

task automatic load_window(input int unsigned n);
  $readmemh("dv/chz/cases/prototype.hex", prototype);
  for (int tap = 0; tap < ProtoTaps; tap++) begin
    reg_write(win_coef_reg(n, tap), 32'(signed'(prototype[tap])));
  end
endtask

// carriers from one master on both bins, then the channelizer and channels
task automatic start_receiver(input bit configure_channels);
  for (int c = 0; c < NumChannels; c++) begin
    carrier[c].symbol_rate = SymbolRate;
    carrier[c].epoch_len = EpochLen;
    carrier[c].carrier_hz = BinSpacingHz * ChannelBin[c];
    carrier[c].start_seconds = 64'd1_700_000_000;
    carrier[c].start_n = 64'd19_990;
    carrier[c].delay_ns = 200.0 + 40.0 * c;
    carrier[c].set_esn0(20.0, tx.noise_sigma);
  end
  signal_on = 1'b1;

  load_window(0);
  reg_write(chz_reg(0, ChzCtrl), chz_ctrl_running);

  if (configure_channels) configure_receiver();
endtask

// matched filter, 17 unique taps of a unit-energy RRC at the channel's rate
task automatic load_matched_filter(input int unsigned c, input real samples_per_symbol,
                                   input real roll_off);
  real taps[MfTaps];
  real energy;
  real peak;
  energy = 0.0;
  peak = 0.0;
  for (int i = 0; i < MfTaps; i++) begin
    taps[i] = cbm_tx_carrier::rrc((real'(i) - real'(MfUnique - 1)) / samples_per_symbol,
                                  roll_off);
    energy += taps[i] * taps[i];
  end
  foreach (taps[i]) begin
    taps[i] = taps[i] / $sqrt(energy);
    if (magnitude(taps[i]) > peak) peak = magnitude(taps[i]);
  end
  for (int i = 0; i < MfUnique; i++) begin
    longint value;
    value = longint'(taps[i] / peak * real'((1 << (MfCoefW - 1)) - 1));
    reg_write(mf_coef_reg(c, i), 32'(value));
  end
endtask

task automatic configure_receiver();
  for (int c = 0; c < NumChannels; c++) begin
    reg_write(chan_reg(c, ChanRoute), chan_route_value(c));
    reg_write(chan_reg(c, ChanTune), 32'h0);
    reg_write(chan_reg(c, ChanInterval), interval_value(SymbolRate));
    reg_write(chan_reg(c, ChanEpochLen), 32'(EpochLen));
    reg_write(chan_reg(c, ChanEpochPeriod), EpochPeriodNs);
    load_matched_filter(c, (333.333333e6 / 16.0) / SymbolRate, 0.25);
  end
  reg_write(RegNcoEpochPeriod, EpochPeriodNs);
  commit_now();
  for (int c = 0; c < NumChannels; c++) reg_write(chan_reg(c, ChanCtrl), 32'h1);
endtask
