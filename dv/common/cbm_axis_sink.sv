// AXI4-Stream sink with seeded random backpressure. TREADY is high on a cycle
// with probability ready_percent (0 to 100, set at any time). Beats gather into
// records, beat 0 in the low bits, which land in the records queue at TLAST
// (record_beats holds each one's length). Protocol faults are $errors and add
// to error_count. Call wait_records(n) to block until n records are queued.
module cbm_axis_sink #(
    parameter int unsigned DataW = 128,
    parameter int unsigned MaxBeats = 3,
    parameter int unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [DataW-1:0] tdata_i,
    input logic tvalid_i,
    input logic tlast_i,
    output logic tready_o
);

  typedef logic [MaxBeats*DataW-1:0] record_t;

  int unsigned ready_percent = 100;
  record_t records[$];
  int unsigned record_beats[$];
  int unsigned beat_count = 0;
  int unsigned record_count = 0;
  int unsigned error_count = 0;
  int unsigned stall_cycles = 0;

  record_t gather;
  int unsigned gather_beats = 0;
  logic [31:0] random_state;
  logic held_valid = 1'b0;
  logic [DataW-1:0] held_data;
  logic held_last;

  // xorshift32, independent of the simulator's generator
  function automatic logic [31:0] next_random(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  initial begin
    random_state = (Seed == 0) ? 32'h2545_F491 : 32'(Seed) ^ 32'h9E37_79B9;
    tready_o = 1'b0;
  end

  always @(posedge clk_i) begin
    logic handshake;

    handshake = tvalid_i === 1'b1 && tready_o === 1'b1;

    if (!rst_ni) begin
      if (tvalid_i !== 1'b0) begin
        error_count++;
        $error("axis: TVALID is %b during reset", tvalid_i);
      end
      held_valid = 1'b0;
    end else begin
      if ($isunknown(tvalid_i)) begin
        error_count++;
        $error("axis: TVALID unknown");
      end

      // a beat that waited must come back unchanged
      if (held_valid) begin
        if (tvalid_i !== 1'b1) begin
          error_count++;
          $error("axis: TVALID dropped before the handshake");
        end else if (tdata_i !== held_data || tlast_i !== held_last) begin
          error_count++;
          $error("axis: TDATA or TLAST changed while TVALID waited");
        end
      end

      if (handshake) begin
        if ($isunknown(tdata_i) || $isunknown(tlast_i)) begin
          error_count++;
          $error("axis: TDATA or TLAST unknown in a handshake");
        end
        if (gather_beats < MaxBeats) gather[gather_beats*DataW+:DataW] = tdata_i;
        gather_beats++;
        beat_count++;
        if (tlast_i === 1'b1) begin
          if (gather_beats > MaxBeats) begin
            error_count++;
            $error("axis: record of %0d beats, at most %0d expected", gather_beats, MaxBeats);
          end
          records.push_back(gather);
          record_beats.push_back(gather_beats);
          record_count++;
          gather = '0;
          gather_beats = 0;
        end
        held_valid = 1'b0;
      end else if (tvalid_i === 1'b1) begin
        held_valid = 1'b1;
        held_data  = tdata_i;
        held_last  = tlast_i;
        stall_cycles++;
      end else begin
        held_valid = 1'b0;
      end
    end

    random_state = next_random(random_state);
    tready_o <= (random_state % 100) < ready_percent;
  end

  task automatic wait_records(input int unsigned count);
    while (records.size() < count) @(posedge clk_i);
  endtask

  // clears the queues and an unfinished record, after a reset of the source
  task automatic flush();
    records.delete();
    record_beats.delete();
    gather = '0;
    gather_beats = 0;
    held_valid = 1'b0;
  endtask

endmodule
