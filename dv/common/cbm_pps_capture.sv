// Converter and capture model for one strobe and sub-cycle code output. Each
// strobe becomes an edge at cycle time + code / code_scale, in ns, where the
// cycle time is time_i (the strobe cycle's local time) when use_local_time is
// set, or else the clock count since reset times cycle_ns. Edges land in the
// edges queue. With align_ns above zero every local-time edge must sit within
// tolerance_ns of a multiple of align_ns within the second, and with period_ns
// above zero every spacing must lie within twice tolerance_ns of it. restart() forgets the last
// edge, so the next spacing is not checked (after a jam or a period change).
// Clearing report keeps the counts but silences the $errors, for tests of
// the checks themselves.
module cbm_pps_capture
  import cbm_pkg::*;
#(
    parameter string Name = "edge"
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,
    input logic [CodeW-1:0] code_i,
    input local_time_t time_i
);

  typedef struct {
    longint cycle;
    longint sec;
    real ns;
    logic [CodeW-1:0] code;
  } edge_t;

  real code_scale = 65536.0 / 3.0;
  real cycle_ns = 3.0;
  bit use_local_time = 1'b0;
  real period_ns = 0.0;
  real tolerance_ns = 3.0 / 65536.0;
  real align_ns = 0.0;
  bit report = 1'b1;

  edge_t edges[$];
  int unsigned edge_count = 0;
  int unsigned error_count = 0;
  int unsigned saturated_count = 0;
  real max_spacing_error_ns = 0.0;

  longint cycle = 0;
  bit have_last = 1'b0;
  edge_t last;

  function automatic real frac_ns(logic [NsFracW-1:0] frac);
    return real'(frac) / (2.0 ** NsFracW);
  endfunction

  // difference b - a in ns
  function automatic real spacing(edge_t a, edge_t b);
    return real'(b.sec - a.sec) * 1.0e9 + (b.ns - a.ns);
  endfunction

  task automatic restart();
    have_last = 1'b0;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk_i) begin
    edge_t current;
    real   offset;
    real   error;
    real   remainder;

    // a start state drawn at random runs one edge before the reset is known
    if (rst_ni === 1'b0) begin
      if (strobe_i !== 1'b0) begin
        error_count++;
        if (report) $error("%s: strobe is %b during reset", Name, strobe_i);
      end
    end else if (rst_ni !== 1'b1) begin
      have_last = 1'b0;
    end else if ($isunknown(strobe_i)) begin
      error_count++;
      if (report) $error("%s: strobe unknown", Name);
    end else if (strobe_i) begin
      if ($isunknown(code_i)) begin
        error_count++;
        if (report) $error("%s: code unknown with the strobe", Name);
      end
      if (code_i == '1) saturated_count++;

      offset = real'(code_i) / code_scale;
      current.cycle = cycle;
      current.code = code_i;
      if (use_local_time) begin
        current.sec = longint'(time_i.sec);
        current.ns  = real'(time_i.ns) + frac_ns(time_i.frac) + offset;
      end else begin
        current.sec = 0;
        current.ns  = real'(cycle) * cycle_ns + offset;
      end
      if (current.ns >= 1.0e9 && use_local_time) begin
        current.sec++;
        current.ns -= 1.0e9;
      end

      if (have_last && period_ns > 0.0) begin
        error = spacing(last, current) - period_ns;
        if (error < 0.0 ? -error > max_spacing_error_ns : error > max_spacing_error_ns)
          max_spacing_error_ns = error < 0.0 ? -error : error;
        if (error > 2.0 * tolerance_ns || error < -2.0 * tolerance_ns) begin
          error_count++;
          if (report)
            $error(
                "%s: edge at cycle %0d is %.6f ns from the last, %.6f ns expected",
                Name,
                cycle,
                spacing(
                    last, current
                ),
                period_ns
            );
        end
      end

      if (use_local_time && align_ns > 0.0) begin
        remainder = current.ns - align_ns * $floor(current.ns / align_ns + 0.5);
        if (remainder > tolerance_ns || remainder < -tolerance_ns) begin
          error_count++;
          if (report)
            $error(
                "%s: edge at %0d s %.6f ns is %.6f ns off the %.3f ns grid",
                Name,
                current.sec,
                current.ns,
                remainder,
                align_ns
            );
        end
      end

      edges.push_back(current);
      edge_count++;
      last = current;
      have_last = 1'b1;
    end
  end

endmodule
