module tb_sfdr
  import cbm_sincos_pkg::*;
();

  localparam int Samples = 65536;
  localparam int Latency = 4;
  localparam int unsigned Step = 32'h0051_2F37;
  localparam int unsigned Start = 32'h0123_4567;
  localparam real Pi = 3.14159265358979323846;
  localparam real MaxErrorLsb = 1.5;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock #(
      .WatchdogCycles(Samples + 1000)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker #(.ErrorLimit(21)) u_check (.cycle_i(cycle));

  logic [31:0] phase;
  logic signed [SinW-1:0] sin_value;
  logic signed [SinW-1:0] cos_value;

  cbm_sincos u_sincos (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .phase_i(phase[31-:SinPhaseW]),
      .sin_o  (sin_value),
      .cos_o  (cos_value)
  );

  // the table against double precision, at the truncated phase plus half its LSB
  function automatic real ideal(input logic [31:0] at, input bit cosine);
    real angle;
    angle = 2.0 * Pi * (real'(at[31-:SinPhaseW]) + 0.5) / real'(64'(1) << SinPhaseW);
    return real'(SinAmplitude) * (cosine ? $cos(angle) : $sin(angle));
  endfunction

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  initial begin
    int fd;
    string dump;
    logic [31:0] sent[$];
    real worst;
    real err;

    if (!$value$plusargs("dump=%s", dump)) begin
      $fatal(1, "no +dump= file given");
    end
    fd = $fopen(dump, "w");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", dump);
    end

    phase = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    worst = 0.0;
    // the sample taken after the edge that ends cycle n belongs to the
    // phase presented Latency cycles earlier
    for (int n = 0; n < Samples + Latency - 1; n++) begin
      phase <= Start + Step * n;
      sent.push_back(Start + Step * n);
      @(posedge clk);
      #0.5;
      if (n >= Latency - 1) begin
        logic [31:0] at;
        at = sent.pop_front();
        $fwrite(fd, "%0d %0d\n", sin_value, cos_value);
        err = magnitude(real'(sin_value) - ideal(at, 0));
        if (err > worst) worst = err;
        err = magnitude(real'(cos_value) - ideal(at, 1));
        if (err > worst) worst = err;
      end
    end
    $fclose(fd);
    u_check.check(worst <= MaxErrorLsb, $sformatf(
          "table error %f LSB above %f", worst, MaxErrorLsb));
    $display("largest table error %f LSB over %0d samples", worst, Samples);

    // quadrant points
    foreach (sent[i]) sent.delete(i);
    for (int q = 0; q < 4; q++) begin
      phase <= 32'(q) << 30;
      repeat (Latency) @(posedge clk);
      #0.5;
      u_check.check(magnitude(real'(sin_value) - ideal(32'(q) << 30, 0)) <= 1.0, $sformatf(
            "sin at quadrant %0d is %0d", q, sin_value));
      u_check.check(magnitude(real'(cos_value) - ideal(32'(q) << 30, 1)) <= 1.0, $sformatf(
            "cos at quadrant %0d is %0d", q, cos_value));
    end

    u_check.report("sine table");
  end

endmodule
