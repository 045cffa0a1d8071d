int load_latency = 0;
logic [31:0] code_scale_word = NcoCodeScaleReset;
// grid that the first 10 MHz edge after a reset or load is measured against; it must
// exceed twice the model's largest offset in ns
real align_grid_ns = 100.0;
bit load_latency_known = 1'b0;
longint load_done_cycle = 0;
longint time_read_cycle = 0;

function automatic real magnitude(real value);
  return value < 0.0 ? -value : value;
endfunction

// register access

task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  logic err;
  u_apb.write_err(addr, data, 4'hF, err);
  check(!err, $sformatf("write 0x%04h completes without PSLVERR", addr));
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  logic err;
  u_apb.read(addr, data, err);
  check(!err, $sformatf("read 0x%04h completes without PSLVERR", addr));
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                          input string what);
  logic [31:0] data;
  reg_read(addr, data);
  check(data === expected, $sformatf("%s: 0x%04h reads 0x%08h, 0x%08h expected", what, addr,
                                     data, expected));
endtask

task automatic commit_now();
  reg_write(RegCommit, CommitNow);
endtask

task automatic wait_cycles(input longint count);
  repeat (count) @(posedge clk);
endtask

// reset, asserted between edges and released at an edge

task automatic apply_reset(input int unsigned cycles);
  if (rst_n) begin
    @(posedge clk);
    #0.7;
    rst_n = 1'b0;
  end
  model_running = 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  release_cycle = cycle;
  @(negedge clk);
  model_sec = '0;
  model_sub = '0;
  model_inc = NominalInc;
  model_running = 1'b1;
  captures_off();
  u_sink.flush();
  wait_reset_sync();
endtask

// the first edge at which the synchronized reset is released, so an access
// started there is in the first cycle after it
task automatic wait_reset_sync();
  while (cycle < release_cycle + ResetSyncCycles) @(posedge clk);
endtask

// captures check spacing and the grid once the model is aligned
`define SYS_CAPTURE_OFF(capture) \
  capture.use_local_time = 1'b1; \
  capture.code_scale = real'(code_scale_word) / 65536.0; \
  capture.period_ns = 0.0; \
  capture.align_ns = 0.0; \
  capture.restart();

`define SYS_CAPTURE_ON(capture, tolerance) \
  capture.use_local_time = 1'b1; \
  capture.code_scale = real'(code_scale_word) / 65536.0; \
  capture.tolerance_ns = tolerance; \
  capture.restart();

`define SYS_CAPTURE_HOLD(capture) \
  held_period[`"capture`"] = capture.period_ns; \
  held_align[`"capture`"] = capture.align_ns; \
  capture.period_ns = 0.0; \
  capture.align_ns = 0.0;

`define SYS_CAPTURE_RESUME(capture) \
  capture.period_ns = held_period[`"capture`"]; \
  capture.align_ns = held_align[`"capture`"]; \
  capture.restart();

real held_period[string];
real held_align[string];

task automatic captures_off();
  `SYS_CAPTURE_OFF(u_pps)
  `SYS_CAPTURE_OFF(u_ten)
  `SYS_CAPTURE_OFF(u_prog)
endtask

// the code is rounded, so a rebuilt edge is within half a step
real code_step_ns = 65536.0 / real'(NcoCodeScaleReset);
real edge_tolerance_ns = 0.5 * code_step_ns + 1.0e-6;

task automatic captures_on(input real prog_period_ns, input real tolerance_ns);
  u_pps.period_ns = 1.0e9;
  u_pps.align_ns = 1.0e9;
  u_ten.period_ns = 100.0;
  u_ten.align_ns = 100.0;
  u_prog.period_ns = prog_period_ns;
  u_prog.align_ns = prog_period_ns;
  `SYS_CAPTURE_ON(u_pps, tolerance_ns)
  `SYS_CAPTURE_ON(u_ten, tolerance_ns)
  `SYS_CAPTURE_ON(u_prog, tolerance_ns)
endtask

// an edge captured before the last model shift, at a whole second
task automatic check_second_edge(input string what, input int offset, input logic [SecW-1:0] sec);
  real ns;
  longint edge_sec;
  edge_sec = longint'(sec);
  ns = 0.0;
  if (what == "PPS") begin
    ns = u_pps.edges[$].ns - real'(offset) * inc_ns(model_inc);
    edge_sec = u_pps.edges[$].sec;
  end
  if (ns >= 1.0e9 - 1000.0) begin
    ns -= 1.0e9;
    edge_sec++;
  end
  check(edge_sec == longint'(sec) && magnitude(ns) <= edge_tolerance_ns, $sformatf(
        "%s at %0d s %.6f ns, %0d s expected", what, edge_sec, ns, sec));
endtask

function automatic real inc_ns(logic [IncW-1:0] inc);
  return real'(inc) / (2.0 ** NsFracW);
endfunction

// aligns the model to the block from the next 10 MHz edge and returns the
// offset in cycles that was taken out
task automatic align_model(input string what, output int offset);
  int unsigned count;
  real rebuilt;
  real residual;
  real step;
  count = u_ten.edge_count;
  while (u_ten.edge_count == count) @(posedge clk);
  @(negedge clk);
  rebuilt = u_ten.edges[$].ns;
  residual = rebuilt - align_grid_ns * $floor(rebuilt / align_grid_ns + 0.5);
  step = inc_ns(model_inc);
  offset = int'($floor(residual / step + 0.5));
  check(offset >= -int'(MaxLoadLatency) && offset <= int'(MaxLoadLatency),
        $sformatf("%s: 10 MHz edge within %0d cycles of the expected time (%.6f ns off)", what,
                  MaxLoadLatency, residual));
  check(magnitude(residual - real'(offset) * step) <= 2.0 * code_step_ns,
        $sformatf("%s: 10 MHz edge on the cycle grid (%.6f ns left)", what,
                  residual - real'(offset) * step));
  shift_model(-offset);
  $display("%s: 10 MHz edge %0d cycles after the last load, code 0x%04h, model moved by %0d cycles",
           what, last_ten_cycle - load_done_cycle, u_ten.edges[$].code, -offset);
endtask

// software time load; the model follows at the write's last edge and is then
// moved by the load latency found earlier

task automatic load_time(input logic [SecW-1:0] sec, input logic [79:0] sub);
  logic [NsW-1:0] ns;
  logic [NsFracW-1:0] frac;
  ns = sub[NsFracW+:NsW];
  frac = sub[NsFracW-1:0];
  reg_write(RegNcoLoadNs, 32'(ns));
  reg_write(RegNcoLoadSecLo, sec[31:0]);
  reg_write(RegNcoLoadSecHi, 32'(sec[47:32]));
  reg_write(RegNcoLoadFracLo, frac[31:0]);
  reg_write(RegNcoLoadFracHi, 32'(frac[47:32]));
  reg_write(RegNcoLoad, 32'h1);
  load_done_cycle = cycle;
  @(negedge clk);
  model_sec = sec;
  model_sub = sub;
  if (load_latency_known) shift_model(-load_latency);

  // edges of the old time scale can still leave until the step cycle
  `SYS_CAPTURE_HOLD(u_pps)
  `SYS_CAPTURE_HOLD(u_ten)
  `SYS_CAPTURE_HOLD(u_prog)
  wait_cycles(MaxLoadLatency);
  `SYS_CAPTURE_RESUME(u_pps)
  `SYS_CAPTURE_RESUME(u_ten)
  `SYS_CAPTURE_RESUME(u_prog)
endtask

// local time over APB; reading the nanoseconds latches the other words, and
// the model is sampled at that read's last edge
task automatic read_time(output local_time_t value, output local_time_t expected);
  logic [31:0] word;
  reg_read(RegNcoTimeNs, word);
  expected = model_time;
  time_read_cycle = cycle;
  value.ns = word[NsW-1:0];
  reg_read(RegNcoTimeSecLo, word);
  value.sec[31:0] = word;
  reg_read(RegNcoTimeSecHi, word);
  value.sec[47:32] = word[15:0];
  reg_read(RegNcoTimeFracLo, word);
  value.frac[31:0] = word;
  reg_read(RegNcoTimeFracHi, word);
  value.frac[47:32] = word[15:0];
endtask

function automatic real time_diff_ns(local_time_t a, local_time_t b);
  return real'(longint'(b.sec) - longint'(a.sec)) * 1.0e9 + (real'(b.ns) - real'(a.ns)) +
      (real'(b.frac) - real'(a.frac)) / (2.0 ** NsFracW);
endfunction

// frequency integrator preload, then the frequency word read back
task automatic preload_integrator(input logic [63:0] value, output logic signed [FreqW-1:0] freq);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(RegDpllPreloadLo, value[31:0]);
  reg_write(RegDpllPreloadHi, value[63:32]);
  reg_write(RegDpllPreload, 32'h1);
  wait_cycles(4);
  reg_read(RegDpllFreqLo, low);
  reg_read(RegDpllFreqHi, high);
  freq = {high[FreqW-33:0], low};
endtask

// sub-second value of nanoseconds and a fraction
function automatic logic [79:0] sub_of(longint unsigned ns, logic [NsFracW-1:0] frac = '0);
  return (80'(ns) << NsFracW) + 80'(frac);
endfunction

// waits until the model passes a local time
task automatic wait_model(input logic [SecW-1:0] sec, input logic [79:0] sub);
  while (model_sec < sec || (model_sec == sec && model_sub < sub)) @(posedge clk);
endtask
