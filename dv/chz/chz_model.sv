package chz_model_pkg;

  localparam int Taps = 512;
  localparam int Bins = 32;
  localparam int Decimation = 16;
  localparam real Pi = 3.14159265358979323846;
  // output lsb in units of coefficient lsb times adc lsb
  localparam real OutputScale = 1.0 / 8192.0;

  typedef real bin_vector_t[2*Bins];

  class chz_model;
    int coef[Taps];
    bit dc_enable;
    int dc_shift;
    real history[Taps];
    int write_position;
    real dc_estimate;
    real cos_table[Bins];
    real sin_table[Bins];
    bin_vector_t frames[longint];

    function new();
      for (int i = 0; i < Bins; i++) begin
        cos_table[i] = $cos(2.0 * Pi * i / Bins);
        sin_table[i] = $sin(2.0 * Pi * i / Bins);
      end
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < Taps; i++) history[i] = 0.0;
      write_position = 0;
      dc_estimate = 0.0;
    endfunction

    // quantization noise of the adc in one bin, output lsb squared, complex
    function real adc_noise_power();
      real sum_squares = 0.0;
      for (int j = 0; j < Taps; j++) sum_squares += real'(coef[j]) * real'(coef[j]);
      return sum_squares / 12.0 * OutputScale * OutputScale;
    endfunction

    // x is the adc value in lsb, already zero for an invalid sample
    function void push(int x, longint frame, int phase);
      real y;
      y = real'(x) - dc_estimate;
      if (dc_enable) dc_estimate = dc_estimate + (real'(x) - dc_estimate) * (2.0 ** (-dc_shift));
      else dc_estimate = 0.0;
      history[write_position] = y;
      write_position = (write_position + 1) % Taps;
      if (phase == Decimation - 1) compute(frame);
    endfunction

    // y[N - j], N the newest sample
    function real delayed(int j);
      return history[(write_position-1-j+2*Taps)%Taps];
    endfunction

    function void compute(longint frame);
      real branch[Bins];
      bin_vector_t result;
      for (int r = 0; r < Bins; r++) begin
        branch[r] = 0.0;
        for (int l = 0; l < Taps / Bins; l++) begin
          branch[r] += real'(coef[r+Bins*l]) * delayed(r + Bins * l);
        end
      end
      // X_k = (-1)^(k m) sum_r u_r exp(+i 2 pi r k / 32)
      for (int k = 0; k < Bins; k++) begin
        real re = 0.0;
        real im = 0.0;
        real sign;
        for (int r = 0; r < Bins; r++) begin
          re += branch[r] * cos_table[(r*k)%Bins];
          im += branch[r] * sin_table[(r*k)%Bins];
        end
        sign = ((frame % 2) == 1 && (k % 2) == 1) ? -1.0 : 1.0;
        result[2*k] = sign * re * OutputScale;
        result[2*k+1] = sign * im * OutputScale;
      end
      frames[frame] = result;
      if (frames.exists(frame - 8)) frames.delete(frame - 8);
    endfunction
  endclass

endpackage
