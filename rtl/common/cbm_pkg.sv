package cbm_pkg;

  // build limits
  localparam int unsigned MaxInputs = 2;
  localparam int unsigned MaxChannels = 8;
  localparam int unsigned ChannelW = 3;
  localparam int unsigned InputW = 1;

  // sample grid
  localparam int unsigned AdcW = 14;
  localparam int unsigned NumBins = 32;
  localparam int unsigned BinW = 5;
  localparam int unsigned FrameCycles = 16;
  localparam int unsigned SlotCycles = 2;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned FrameW = 32;

  // channelizer
  localparam int unsigned ProtoTaps = 512;
  localparam int unsigned ProtoTapW = 9;
  localparam int unsigned WinCoefW = 18;
  localparam int unsigned HistW = 20;
  localparam int unsigned HistFracW = 4;
  localparam int unsigned BinSampleW = 24;
  localparam int unsigned DcShiftW = 5;

  // demodulator
  localparam int unsigned PhaseW = 32;
  localparam int unsigned CarrierPhaseW = 24;
  localparam int unsigned DemodW = 18;
  localparam int unsigned MfTaps = 33;
  localparam int unsigned MfUnique = 17;
  localparam int unsigned MfCoefW = 18;
  localparam int unsigned MuW = 20;
  localparam int unsigned IntervalIntW = 4;
  localparam int unsigned IntervalW = IntervalIntW + MuW;
  localparam int unsigned SoftW = 12;
  localparam int unsigned PowerW = 24;
  localparam int unsigned GainW = 16;
  localparam int unsigned LockThreshW = 16;

  // signal format
  localparam int unsigned SyncLen = 64;
  localparam logic [SyncLen-1:0] SyncWord = 64'hC10C_53D1_C96E_CD5F;
  localparam int unsigned TimecodeW = 96;
  localparam int unsigned CrcW = 16;
  localparam logic [CrcW-1:0] CrcPoly = 16'h8005;
  localparam logic [CrcW-1:0] CrcInit = 16'hFFFF;
  localparam int unsigned TimecodeStart = SyncLen;
  localparam int unsigned CrcStart = TimecodeStart + TimecodeW;
  localparam int unsigned FillStart = CrcStart + CrcW;
  localparam int unsigned PnW = 9;
  localparam logic [PnW-1:0] PnSeed = 9'h1FF;
  localparam int unsigned EpochLenW = 14;
  localparam int unsigned MinEpochLen = 250;
  localparam int unsigned MaxEpochLen = 10000;
  localparam int unsigned EpochIndexW = 10;
  localparam int unsigned RefIdW = 16;
  localparam int unsigned LeapW = 2;
  localparam int unsigned TcStatusW = 20;
  localparam int unsigned TcStatusSos = 0;
  localparam int unsigned TcStatusMasterValid = 1;

  // time scale
  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 30;
  localparam int unsigned NsFracW = 48;
  localparam int unsigned ToaFracW = 16;
  localparam int unsigned IncIntW = 4;
  localparam int unsigned IncW = IncIntW + NsFracW;
  localparam int unsigned FreqW = 40;
  localparam int unsigned LoopIntegW = 64;
  localparam int unsigned CodeW = 16;
  localparam int unsigned PeriodW = 30;
  localparam int unsigned GroupDelayW = 32;
  localparam int unsigned NsPerSecond = 1_000_000_000;
  localparam int unsigned JamCountW = 8;
  localparam int unsigned EpochCountW = 32;
  localparam int unsigned GenW = 4;

  // epoch rate
  localparam int unsigned M2W = 40;
  localparam int unsigned M4W = 64;
  localparam int unsigned SymCountW = 14;
  localparam int unsigned EsN0W = 16;
  localparam int unsigned CounterW = 16;

  // bus
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxisDataW = 128;
  localparam int unsigned RecordBeats = 3;

  // transmitter
  localparam int unsigned DacW = AdcW;
  localparam int unsigned TxPeriodIntW = 10;
  localparam int unsigned TxPeriodFracW = 32;
  localparam int unsigned TxPeriodW = TxPeriodIntW + TxPeriodFracW;
  localparam int unsigned TxRecipW = 32;
  localparam int unsigned TxRecipShift = 39;
  localparam int unsigned TxOffsetW = 40;
  localparam int unsigned TxGainW = 16;
  localparam int unsigned TxBaseW = 20;
  localparam int unsigned TxInterpW = 20;
  localparam int unsigned EpochNumW = 15;

  // equalizer
  localparam int unsigned EqLookahead = 3;
  localparam int unsigned EqDelay = 2 * EqLookahead;
  localparam int EqLagMin = -3;
  localparam int EqLagMax = 15;
  localparam int unsigned EqLags = EqLagMax - EqLagMin + 1;
  localparam int unsigned EqWindow = 3;
  localparam int unsigned EqTablePoints = 256;
  localparam int unsigned EqTableStepShift = 4;
  localparam int unsigned EqTableValueW = 20;
  localparam int unsigned EqTableValueFracW = 18;
  localparam int unsigned EqTableSlopeW = 19;
  localparam int unsigned EqTableSlopeFracW = 16;
  localparam int unsigned EqBlockSymbols = 32;
  localparam int unsigned EqBlockTokens = 128;
  localparam int unsigned EqSearchBlocks = 32;
  localparam int unsigned EqSearchLagFirst = 2;
  localparam int unsigned EqSearchLagLast = 25;
  localparam int unsigned EqSearchLags = EqSearchLagLast - EqSearchLagFirst + 1;
  localparam int unsigned EqStartGainShift = 10;
  localparam int unsigned EqWarmBlocks = 4;
  localparam int unsigned EqEngineCycles = 240;
  localparam int unsigned EqStepW = 4;
  localparam int unsigned EqStepMin = 4;
  localparam int unsigned EqThreshW = 16;
  localparam int unsigned EqThreshFracW = 12;
  localparam int unsigned EqFloorW = 5;
  localparam int unsigned EqLostW = 8;
  localparam int unsigned EqGainW = 28;
  localparam int unsigned EqGainFracW = 10;
  localparam int unsigned EqDelayW = 20;
  localparam int unsigned EqDelayFracW = 16;
  localparam int unsigned EqAmpW = 28;
  localparam int unsigned EqAmpFracW = 10;
  localparam int unsigned EqEstWords = 5;
  localparam int unsigned EqSettleW = 16;
  localparam int unsigned EqSettleDefault = 5000;

  typedef logic [ChannelW-1:0] channel_t;
  typedef logic [FrameW-1:0] frame_t;
  typedef logic [GenW-1:0] gen_t;

  typedef struct packed {
    logic signed [BinSampleW-1:0] re;
    logic signed [BinSampleW-1:0] im;
  } bin_sample_t;

  typedef struct packed {
    logic signed [DemodW-1:0] re;
    logic signed [DemodW-1:0] im;
  } demod_sample_t;

  // position of an interpolant on the bin-sample grid
  typedef struct packed {
    frame_t frame;
    logic [MuW-1:0] frac;
  } position_t;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [NsFracW-1:0] frac;
  } local_time_t;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [ToaFracW-1:0] frac;
  } toa_time_t;

  // channelizer output, two bins per cycle
  typedef struct packed {
    logic valid;
    frame_t frame;
    logic [BinW-1:0] bin_even;
    bin_sample_t sample_even;
    bin_sample_t sample_odd;
  } bin_pair_t;

  // demodulator tokens, one per two-cycle slot
  typedef struct packed {
    logic slot;
    channel_t channel;
    frame_t frame;
    logic data_valid;
    logic channel_reset;
    gen_t gen;
    bin_sample_t sample;
  } token_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    frame_t frame;
    logic data_valid;
    logic channel_reset;
    gen_t gen;
    demod_sample_t sample;
  } mf_token_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    logic channel_reset;
    gen_t gen;
    logic strobe;
    logic on_time;
    position_t position;
    demod_sample_t sample;
    logic sym_lock;
  } interp_token_t;

  // equalizer state carried to the record
  typedef enum logic [1:0] {
    EchoSearching = 2'd0,
    EchoNone = 2'd1,
    EchoTracking = 2'd2,
    EchoLimit = 2'd3
  } echo_state_e;

  typedef struct packed {
    logic on;
    logic adapt;
    logic settled;
    echo_state_e echo;
  } eq_state_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    logic channel_reset;
    gen_t gen;
    logic strobe;
    position_t position;
    logic signed [SoftW-1:0] soft_symbol;
    logic [PowerW-1:0] power;
    logic car_lock;
    logic sym_lock;
    eq_state_t eq;
  } symbol_token_t;

  // per-channel carrier correction fed back to the mixer
  typedef struct packed {
    logic signed [PhaseW-1:0] freq;
    logic [CarrierPhaseW-1:0] phase;
  } carrier_corr_t;

  typedef enum logic [1:0] {
    RecordReceive = 2'd0,
    RecordTransmit = 2'd1
  } record_type_e;

  // epoch tick with the boundary it marks, aligned to the second
  typedef struct packed {
    logic tick;
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [EpochNumW-1:0] number;
  } epoch_tick_t;

  typedef struct packed {
    logic [M2W-1:0] m2;
    logic [M4W-1:0] m4;
    logic [SymCountW-1:0] count;
  } moments_t;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [EpochIndexW-1:0] index;
    logic [RefIdW-1:0] ref_id;
    logic [LeapW-1:0] leap;
    logic [TcStatusW-1:0] status;
  } timecode_t;

  // frame sync events
  typedef struct packed {
    logic detect;
    logic complete;
    channel_t channel;
    gen_t gen;
    logic polarity;
    logic slip;
    timecode_t timecode;
    logic [CrcW-1:0] crc_rx;
    logic crc_ok;
    logic car_lock;
    logic sym_lock;
    logic frame_lock;
    eq_state_t eq;
    moments_t moments;
  } frame_event_t;

  // frame time stamp from the time NCO, taken at the frame counter's step
  typedef struct packed {
    frame_t frame;
    local_time_t time_stamp;
    logic [IncW-1:0] increment;
    logic [EpochCountW-1:0] epoch_count;
    logic [JamCountW-1:0] jam_count;
  } frame_stamp_t;

  typedef struct packed {
    logic [47:0] sum0;
    logic [63:0] sum1;
    position_t newest;
    frame_stamp_t stamp;
    logic [JamCountW-1:0] first_jam_count;
    logic window_valid;
  } toa_snapshot_t;

  typedef struct packed {
    channel_t channel;
    gen_t gen;
    timecode_t timecode;
    logic [CrcW-1:0] crc_rx;
    logic crc_ok;
    logic polarity;
    logic slip;
    logic car_lock;
    logic sym_lock;
    logic frame_lock;
    logic [EsN0W-1:0] esn0;
    toa_time_t toa;
    logic toa_valid;
    logic [EpochCountW-1:0] epoch_count;
    eq_state_t eq;
  } epoch_record_t;

  // one transmitted epoch, issued when its sync word starts
  typedef struct packed {
    timecode_t timecode;
    toa_time_t on_time;
    logic [JamCountW-1:0] jam_count;
  } tx_record_t;

  // baseband from the shaper, one sample per frame on the frame grid
  typedef struct packed {
    logic valid;
    logic active;
    logic signed [TxBaseW-1:0] sample;
  } tx_base_t;

  // interpolated baseband, one sample per cycle
  typedef struct packed {
    logic active;
    logic signed [TxInterpW-1:0] sample;
  } tx_interp_t;

  // coefficient RAM access from the register block; req holds until ack
  localparam int unsigned RamAddrW = 12;

  typedef struct packed {
    logic req;
    logic we;
    logic [RamAddrW-1:0] addr;
    logic [ApbDataW-1:0] wdata;
  } ram_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [ApbDataW-1:0] rdata;
  } ram_rsp_t;

  // one-cycle event pulses for counters and interrupt status
  localparam int unsigned ChzStages = 7;

  typedef struct packed {
    logic sample_invalid;
    logic overrange;
    logic [ChzStages-1:0] saturation;
    logic [ChzStages-1:0] overflow;
  } chz_events_t;

  typedef struct packed {
    logic crc_error;
    logic cycle_slip;
    logic lock_loss;
    logic sync_miss;
    logic frame_lock_loss;
    logic request_overrun;
    logic index_mismatch;
    logic outlier;
  } chan_events_t;

  // sticky saturation flags of the time-shared demodulator, per channel
  typedef struct packed {
    logic mixer_saturation;
    logic mf_saturation;
    logic eq_saturation;
    logic eq_limit;
  } demod_events_t;

  typedef struct packed {
    logic ref_switch;
    logic ref_lost;
    logic holdover_enter;
    logic jam;
    logic integ_saturation;
    logic time_valid_set;
  } time_events_t;

  typedef enum logic [1:0] {
    LoopIdle = 2'd0,
    LoopAcquire = 2'd1,
    LoopTrack = 2'd2,
    LoopHoldover = 2'd3
  } loop_state_e;

  typedef enum logic [1:0] {
    EdgePps = 2'd0,
    Edge10M = 2'd1,
    EdgeProg = 2'd2,
    EdgeEpoch = 2'd3
  } edge_id_e;

  localparam int unsigned NumEdges = 4;

  typedef struct packed {
    logic strobe;
    logic [CodeW-1:0] code;
  } edge_out_t;

  // configuration, committed at the epoch tick unless noted
  typedef struct packed {
    logic enable;
    logic dc_enable;
    logic [DcShiftW-1:0] dc_shift;
  } chz_cfg_t;

  typedef struct packed {
    logic enable;
    logic [InputW-1:0] input_sel;
    logic [BinW-1:0] bin;
    logic [PhaseW-1:0] tune;
    logic [IntervalW-1:0] interval;
    logic [EpochLenW-1:0] epoch_len;
    logic [GainW-1:0] tr_kp;
    logic [GainW-1:0] tr_ki;
    logic [GainW-1:0] cr_kp;
    logic [GainW-1:0] cr_ki;
    logic [GainW-1:0] cr_kf;
    logic [GainW-1:0] cr_k3;
    logic fll_enable;
    logic third_enable;
    logic [LockThreshW-1:0] car_lock_on;
    logic [LockThreshW-1:0] car_lock_off;
    logic [LockThreshW-1:0] sym_lock_on;
    logic [LockThreshW-1:0] sym_lock_off;
    logic [15:0] sync_thresh;
    logic [7:0] fly_window;
    logic [3:0] miss_limit;
    logic signed [GroupDelayW-1:0] group_delay;
    logic [3:0] priority_level;
    logic [PeriodW-1:0] epoch_period;
    logic eq_enable;
    logic eq_adapt;
    logic [EqStepW-1:0] eq_step_gain;
    logic [EqStepW-1:0] eq_step_delay;
    logic [EqStepW-1:0] eq_step_ref;
    logic [EqThreshW-1:0] eq_threshold;
    logic [EqFloorW-1:0] eq_floor;
    logic [EqLostW-1:0] eq_lost;
  } chan_cfg_t;

  // the channel fields that the sequencer reads
  typedef struct packed {
    logic enable;
    logic [InputW-1:0] input_sel;
    logic [BinW-1:0] bin;
  } seq_cfg_t;

  typedef struct packed {
    logic [31:0] outlier_thresh;
    logic [31:0] switch_margin;
    logic [7:0] lost_epochs;
    logic [EsN0W-1:0] min_esn0;
    logic [3:0] crc_window;
    logic [31:0] buildout_step;
    logic [3:0] offset_avg_shift;
    logic [MaxChannels-1:0] ref_enable;
    logic [EqSettleW-1:0] eq_settle;
  } sel_cfg_t;

  localparam int unsigned AcqSteps = 4;

  typedef struct packed {
    logic [31:0] kp;
    logic [31:0] ki;
    logic [15:0] dwell;
  } acq_step_t;

  typedef struct packed {
    logic enable;
    logic [31:0] kp;
    logic [31:0] ki;
    acq_step_t [AcqSteps-1:0] acq;
    logic [3:0] hold_avg_shift;
    logic third_enable;
  } dpll_cfg_t;

  typedef struct packed {
    logic [IncW-1:0] nominal_inc;
    logic [PeriodW-1:0] epoch_period;
    logic [PeriodW-1:0] prog_period;
    logic [31:0] code_scale;
  } nco_cfg_t;

  typedef struct packed {
    logic enable;
    logic [TxPeriodW-1:0] period;
    logic [TxRecipW-1:0] recip;
    logic signed [TxOffsetW-1:0] offset;
    logic [EpochLenW-1:0] epoch_len;
    logic [PhaseW-1:0] tune;
    logic [TxGainW-1:0] gain;
    logic [RefIdW-1:0] ref_id;
    logic [LeapW-1:0] leap;
    logic [TcStatusW-1:0] status;
  } tx_cfg_t;

endpackage
