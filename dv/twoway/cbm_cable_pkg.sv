package cbm_cable_pkg;

  localparam real Pi = 3.14159265358979323846;
  localparam real CycleNs = 3.0;
  localparam real ClockHz = 1.0e9 / CycleNs;
  localparam int unsigned Taps = 16;
  localparam int unsigned History = 2048;

  // a band of the fit, as frequencies in Hz
  typedef struct {
    real low_hz;
    real high_hz;
  } band_t;

  // Fractional delay of Taps taps fitted in least squares to exp(-j w D) over the carriers'
  // bands. A windowed sinc would need its centre, half the length, as latency, which a 5 ns
  // cable cannot spare. A weak weight over the whole band keeps the gain off the bands
  // near one.
  function automatic void design_delay(input real delay_cycles, input band_t bands[$],
                                       output real taps[Taps]);
    real normal[Taps][Taps + 1];
    real weight;

    foreach (normal[i, j]) normal[i][j] = 0.0;
    for (int part = 0; part <= bands.size(); part++) begin
      real low;
      real high;
      int points;
      if (part < bands.size()) begin
        low = bands[part].low_hz / ClockHz;
        high = bands[part].high_hz / ClockHz;
        weight = 1.0;
        points = 400;
      end else begin
        low = 0.0;
        high = 0.5;
        weight = 1.0e-7;
        points = 2000;
      end
      for (int p = 0; p < points; p++) begin
        real omega;
        omega = 2.0 * Pi * (low + (high - low) * real'(p) / real'(points - 1));
        for (int i = 0; i < Taps; i++) begin
          for (int j = 0; j < Taps; j++) normal[i][j] += weight * $cos(omega * real'(i - j));
          normal[i][Taps] += weight * $cos(omega * (real'(i) - delay_cycles));
        end
      end
    end

    // ridge, then elimination with partial pivoting
    begin
      real trace;
      trace = 0.0;
      for (int i = 0; i < Taps; i++) trace += normal[i][i];
      for (int i = 0; i < Taps; i++) normal[i][i] += 1.0e-12 * trace / Taps;
    end
    for (int col = 0; col < Taps; col++) begin
      int pivot;
      pivot = col;
      for (int row = col + 1; row < Taps; row++) begin
        if (normal[row][col] * normal[row][col] > normal[pivot][col] * normal[pivot][col]) pivot = row;
      end
      for (int k = 0; k <= Taps; k++) begin
        real swap;
        swap = normal[col][k];
        normal[col][k] = normal[pivot][k];
        normal[pivot][k] = swap;
      end
      for (int row = 0; row < Taps; row++) begin
        real factor;
        if (row == col) continue;
        factor = normal[row][col] / normal[col][col];
        for (int k = col; k <= Taps; k++) normal[row][k] -= factor * normal[col][k];
      end
    end
    for (int i = 0; i < Taps; i++) taps[i] = normal[i][Taps] / normal[i][i];
  endfunction

  // group delay in cycles and gain of a tap set at one frequency
  function automatic void response(input real taps[Taps], input real hz, output real gain,
                                   output real group_cycles);
    real omega;
    real re;
    real im;
    real dre;
    real dim;
    omega = 2.0 * Pi * hz / ClockHz;
    re = 0.0;
    im = 0.0;
    dre = 0.0;
    dim = 0.0;
    for (int k = 0; k < Taps; k++) begin
      re += taps[k] * $cos(omega * k);
      im -= taps[k] * $sin(omega * k);
      dre -= taps[k] * k * $sin(omega * k);
      dim -= taps[k] * k * $cos(omega * k);
    end
    gain = $sqrt(re * re + im * im);
    // -d(phase)/d(omega) of H = sum h_k exp(-j omega k)
    group_cycles = -(re * dim - im * dre) / (re * re + im * im);
  endfunction

  // One direction of a reciprocal coax cable: a direct wave of the cable's delay and one
  // echo, each a bulk delay of whole cycles and a fitted fractional part.
  class cbm_cable;
    real delay_ns;
    real echo_delay_ns;
    real echo_gain;
    int direct_bulk;
    int echo_bulk;
    real direct_taps[Taps];
    real echo_taps[Taps];
    real history[History];
    longint count = 0;

    // the fractional part sits near the filter's centre when the delay allows
    static function int bulk_of(real cycles);
      int bulk;
      bulk = int'($floor(cycles - (Taps - 1) / 2.0));
      return bulk < 0 ? 0 : bulk;
    endfunction

    function new(real delay, real echo_delay, real echo_level, band_t bands[$]);
      real cycles;
      delay_ns = delay;
      echo_delay_ns = echo_delay;
      echo_gain = echo_level;
      cycles = delay_ns / CycleNs;
      direct_bulk = bulk_of(cycles);
      design_delay(cycles - direct_bulk, bands, direct_taps);
      cycles = (delay_ns + echo_delay_ns) / CycleNs;
      echo_bulk = bulk_of(cycles);
      design_delay(cycles - echo_bulk, bands, echo_taps);
      foreach (history[i]) history[i] = 0.0;
    endfunction

    // group delay error of the direct wave at a frequency, in ns
    function real delay_error_ns(real hz);
      real gain;
      real group_cycles;
      response(direct_taps, hz, gain, group_cycles);
      return (real'(direct_bulk) + group_cycles) * CycleNs - delay_ns;
    endfunction

    function real tap_sum(int bulk, real taps[Taps]);
      real sum;
      sum = 0.0;
      for (int k = 0; k < Taps; k++) begin
        longint index;
        index = count - 1 - bulk - k;
        if (index >= 0) sum += taps[k] * history[index%History];
      end
      return sum;
    endfunction

    // one sample in, the far end's sample of the same cycle out
    function real step(real value);
      real sum;
      history[count%History] = value;
      count++;
      sum = tap_sum(direct_bulk, direct_taps);
      if (echo_gain != 0.0) sum += echo_gain * tap_sum(echo_bulk, echo_taps);
      return sum;
    endfunction
  endclass

endpackage
