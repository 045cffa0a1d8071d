package cbm_tb_regs_pkg;

  import cbm_pkg::*;

  // one register of the generated map
  typedef struct {
    string name;
    int unsigned window;
    logic [31:0] offset;
    int unsigned access;
    logic [31:0] reset;
    bit has_reset;
    logic [31:0] mask;
  } reg_entry_t;

  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessSh = 1;
  localparam int unsigned AccessRo = 2;
  localparam int unsigned AccessW1c = 3;
  localparam int unsigned AccessWc = 4;
  localparam int unsigned AccessW1p = 5;

  // window addresses
  function automatic logic [15:0] window_base(int unsigned window, int unsigned index);
    case (window)
      0: return 16'h0000;
      1: return 16'h0100 + 16'(index) * 16'h80;
      2: return 16'h0400 + 16'(index) * 16'h80;
      3: return 16'h0800;
      4: return 16'h0900;
      5: return 16'h0A00;
      6: return 16'h0B00;
      default: return 16'h0C00;
    endcase
  endfunction

  function automatic int unsigned window_count(int unsigned window, int unsigned num_inputs,
                                               int unsigned num_channels);
    if (window == 1) return num_inputs;
    if (window == 2) return num_channels;
    return 1;
  endfunction

  // the beat layout of the specification, written out field by field
  function automatic logic [RecordBeats*AxisDataW-1:0] pack_record(epoch_record_t r);
    logic [RecordBeats*AxisDataW-1:0] bits;
    bits = '0;
    bits[2:0] = r.channel;
    bits[6:3] = r.gen;
    bits[7] = r.crc_ok;
    bits[8] = r.polarity;
    bits[9] = r.slip;
    bits[10] = r.car_lock;
    bits[11] = r.sym_lock;
    bits[12] = r.frame_lock;
    bits[28:13] = r.esn0;
    bits[44:29] = r.crc_rx;
    bits[51:45] = r.timecode.status[6:0];
    bits[53:52] = r.timecode.leap;
    bits[69:54] = r.timecode.ref_id;
    bits[79:70] = r.timecode.index;
    bits[127:80] = r.timecode.sec;
    bits[143:128] = r.toa.frac;
    bits[173:144] = r.toa.ns;
    bits[221:174] = r.toa.sec;
    bits[253:222] = r.epoch_count;
    bits[254] = r.toa_valid;
    bits[268:256] = r.timecode.status[19:7];
    bits[272] = r.eq.on;
    bits[273] = r.eq.adapt;
    bits[274] = r.eq.settled;
    bits[276:275] = r.eq.echo;
    bits[383:382] = 2'd0;
    return bits;
  endfunction

  function automatic logic [RecordBeats*AxisDataW-1:0] pack_tx_record(tx_record_t r);
    logic [RecordBeats*AxisDataW-1:0] bits;
    bits = '0;
    bits[51:45] = r.timecode.status[6:0];
    bits[53:52] = r.timecode.leap;
    bits[69:54] = r.timecode.ref_id;
    bits[79:70] = r.timecode.index;
    bits[127:80] = r.timecode.sec;
    bits[143:128] = r.on_time.frac;
    bits[173:144] = r.on_time.ns;
    bits[221:174] = r.on_time.sec;
    bits[229:222] = r.jam_count;
    bits[268:256] = r.timecode.status[19:7];
    bits[383:382] = 2'd1;
    return bits;
  endfunction

  function automatic tx_record_t random_tx_record();
    logic [32*8-1:0] raw;
    for (int i = 0; i < 8; i++) raw[32*i+:32] = $urandom();
    return raw[$bits(tx_record_t)-1:0];
  endfunction

  function automatic epoch_record_t random_record();
    logic [32*9-1:0] raw;
    for (int i = 0; i < 9; i++) raw[32*i+:32] = $urandom();
    return raw[$bits(epoch_record_t)-1:0];
  endfunction

endpackage
