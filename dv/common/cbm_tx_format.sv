package cbm_tx_format_pkg;

  localparam int unsigned SyncLen = 64;
  localparam logic [63:0] SyncWord = 64'hC10C_53D1_C96E_CD5F;
  localparam int unsigned TimecodeW = 96;
  localparam int unsigned TimecodeStart = 64;
  localparam int unsigned CrcStart = 160;
  localparam int unsigned FillStart = 176;
  localparam longint unsigned NsPerSecond = 64'd1_000_000_000;

  typedef struct {
    longint unsigned seconds;
    int unsigned n;
    int unsigned ref_id;
    int unsigned leap;
    bit master_valid;
  } timecode_fields_t;

  // crc-16/cms, msb first
  function automatic logic [15:0] crc16_bits(input logic [TimecodeW-1:0] bits);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = TimecodeW - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h8005;
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_bytes(input byte unsigned data[]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (data[k]) begin
      for (int i = 7; i >= 0; i--) begin
        logic feedback;
        feedback = crc[15] ^ data[k][i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h8005;
      end
    end
    return crc;
  endfunction

  function automatic logic [TimecodeW-1:0] pack_timecode(input timecode_fields_t fields);
    logic [TimecodeW-1:0] word;
    word = '0;
    word[95:48] = fields.seconds[47:0];
    word[47:38] = fields.n[9:0];
    word[37:22] = fields.ref_id[15:0];
    word[21:20] = fields.leap[1:0];
    word[0] = (fields.n == 0);
    word[1] = fields.master_valid;
    return word;
  endfunction

  // symbols 0..length-1 of one epoch as bits (0 maps to +1)
  function automatic void epoch_bits(input logic [TimecodeW-1:0] timecode,
                                     input int unsigned length, ref bit bits[]);
    logic [15:0] crc;
    logic [ 8:0] pn;
    crc  = crc16_bits(timecode);
    bits = new[length];
    for (int j = 0; j < SyncLen; j++) bits[j] = SyncWord[63-j];
    for (int j = 0; j < TimecodeW; j++) bits[TimecodeStart+j] = timecode[95-j];
    for (int j = 0; j < 16; j++) bits[CrcStart+j] = crc[15-j];
    pn = 9'h1FF;
    for (int j = FillStart; j < length; j++) begin
      bits[j] = pn[8];
      pn = {pn[7:0], pn[8] ^ pn[4]};
    end
  endfunction

endpackage
