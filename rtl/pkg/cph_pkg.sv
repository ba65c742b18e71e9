package cph_pkg;

  // frame and channel geometry
  localparam int unsigned NumSlots = 9;
  localparam int unsigned MaxEngines = 4;
  localparam int unsigned MaxChannels = MaxEngines * NumSlots;
  localparam int unsigned NumBands = 3;
  localparam int unsigned CyclesPerSample = 9;

  localparam int unsigned SlotWidth = 4;
  localparam int unsigned EngineWidth = 2;
  localparam int unsigned ChanWidth = 6;
  localparam int unsigned GenWidth = 8;
  localparam int unsigned ChipWidth = 20;
  localparam int unsigned SecWidth = 5;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [ChipWidth-1:0] chip_t;
  typedef logic [SecWidth-1:0] sec_t;
  typedef logic [63:0] rx_time_t;

  typedef enum logic [1:0] {
    BandL1 = 2'd0,
    BandL2 = 2'd1,
    BandL5 = 2'd2
  } band_e;

  typedef enum logic [1:0] {
    SigCa  = 2'd0,
    SigL2c = 2'd1,
    SigL5  = 2'd2
  } sig_e;

  // fixed code geometry
  localparam int unsigned CaEpochChips = 1023;
  localparam int unsigned L2cEpochChips = 1023;
  localparam int unsigned L5EpochChips = 10230;
  localparam int unsigned SecPeriod = 20;

  // coherent interval select, in epochs: 1, 2, 4, 5, 10, 20
  typedef enum logic [2:0] {
    Coh1  = 3'd0,
    Coh2  = 3'd1,
    Coh4  = 3'd2,
    Coh5  = 3'd3,
    Coh10 = 3'd4,
    Coh20 = 3'd5
  } coh_e;

  // epochs that close an interval, indexed by secondary index of the epoch sample
  function automatic logic coh_boundary(coh_e coh, sec_t index);
    logic [SecPeriod-1:0] mask;
    unique case (coh)
      Coh1: mask = 20'hFFFFF;
      Coh2: mask = 20'h55555;
      Coh4: mask = 20'h11111;
      Coh5: mask = 20'h08421;
      Coh10: mask = 20'h00401;
      Coh20: mask = 20'h00001;
      default: mask = 20'h00000;
    endcase
    return (32'(index) < SecPeriod) ? mask[index] : 1'b0;
  endfunction

  // sum of two secondary indices or epoch counts modulo 20, each below 20
  function automatic sec_t sec_add(sec_t a, sec_t b);
    logic [SecWidth:0] sum;
    sum = (SecWidth + 1)'(a) + (SecWidth + 1)'(b);
    return (sum >= (SecWidth + 1)'(SecPeriod)) ? sec_t'(sum - (SecWidth + 1)'(SecPeriod)) :
        sec_t'(sum);
  endfunction

  // difference a - b modulo 20, each below 20
  function automatic sec_t sec_sub(sec_t a, sec_t b);
    return (a >= b) ? a - b :
        sec_t'((SecWidth + 1)'(a) + (SecWidth + 1)'(SecPeriod) - (SecWidth + 1)'(b));
  endfunction

  function automatic logic coh_legal(logic [2:0] code);
    return code <= 3'd5;
  endfunction

  // samples
  typedef struct packed {
    logic signed [3:0] i;
    logic signed [3:0] q;
  } sample_t;

  typedef struct packed {
    logic valid;
    logic tic;
    rx_time_t rx_time;
    sample_t [NumBands-1:0] sample;
  } sample_bus_t;

  // slot configuration, written by the command path only
  typedef struct packed {
    logic enable;
    sig_e sig;
    band_e band;
    logic rec_en;
    logic [26:0] code0;
    logic [26:0] code1;
    logic [12:0] code2;
    chip_t code_len;
    chip_t short_len;
    logic [SecPeriod-1:0] nh_data;
    logic [SecPeriod-1:0] nh_pilot;
    logic [31:0] half_spacing;
  } slot_cfg_t;

  // Pending update, posted by STEER or by the loops. A loop post gives its secondary phase as the
  // index less the epoch count, modulo 20, so it holds at whichever dump epoch it lands.
  typedef struct packed {
    logic valid;
    logic from_loop;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    logic signed [31:0] slew_chips;
    logic [31:0] slew_frac;
    logic coh_valid;
    coh_e coh;
    logic sec_valid;
    sec_t sec_phase;
  } update_t;

  // flags of a pending update, kept in flops for the hold-off rule
  typedef struct packed {
    logic valid;
    logic from_loop;
    logic coh_valid;
    logic sec_valid;
  } update_flags_t;

  // command path to the engines
  typedef enum logic [2:0] {
    ChanNop      = 3'd0,
    ChanOpen     = 3'd1,
    ChanClose    = 3'd2,
    ChanSteer    = 3'd3,
    ChanLoopsOn  = 3'd4,
    ChanLoopsOff = 3'd5
  } chan_op_e;

  typedef struct packed {
    chan_op_e op;
    chan_t chan;
    slot_cfg_t cfg;
    update_t update;
  } chan_cmd_t;

  // engine to code generator, one request per cycle in slot order
  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  init;
    logic  step;
    logic  early_next;
    logic  late_prev;
    logic  sec_load;
    sec_t  sec_phase;
  } code_req_t;

  localparam int unsigned CodeLatency = 2;

  // replica chip: en clear means zero, sign set means -1
  typedef struct packed {
    logic en;
    logic sign;
  } chip_val_t;

  typedef struct packed {
    chip_val_t data;
    chip_val_t pilot;
  } chip_pair_t;

  typedef struct packed {
    logic valid;
    slot_t slot;
    chip_pair_t early;
    chip_pair_t prompt;
    chip_pair_t late;
    chip_t chip;
    sec_t sec;
    logic wrap;
    sec_t sec_next;
  } code_rsp_t;

  // dump mailbox
  typedef struct packed {
    logic signed [31:0] q;
    logic signed [31:0] i;
  } cplx_t;

  localparam int unsigned SumDataEarly = 0;
  localparam int unsigned SumDataPrompt = 1;
  localparam int unsigned SumDataLate = 2;
  localparam int unsigned SumPilotEarly = 3;
  localparam int unsigned SumPilotPrompt = 4;
  localparam int unsigned SumPilotLate = 5;
  localparam int unsigned NumSums = 6;

  typedef cplx_t [NumSums-1:0] sums_t;

  typedef struct packed {
    logic rsvd;
    logic lost;
    logic first;
    logic slew;
    logic loop;
    logic applied;
  } dump_flags_t;

  // The epoch count modulo 20 and the secondary index of the dump epoch before any update applied
  // there, and the coherent length and the epochs of the dumped interval. The count modulo 20 runs
  // on across the wrap of the 32-bit epoch count.
  typedef struct packed {
    sec_t epoch_mod;
    sec_t sec_index;
    coh_e coh;
    logic [4:0] epochs;
  } dump_align_t;

  typedef struct packed {
    logic [31:0] epoch;
    rx_time_t rx_time;
    logic [31:0] carr_fcw_used;
    logic [31:0] code_fcw_used;
    logic [31:0] carr_fcw_next;
    logic [31:0] code_fcw_next;
    gen_t gen;
    dump_flags_t flags;
    dump_align_t align;
  } dump_hdr_t;

  typedef struct packed {
    dump_hdr_t hdr;
    sums_t sums;
  } mbox_entry_t;

  // The loops keep the low bits of the epoch count for the dump interval. They take a queued
  // channel within a few thousand cycles, far fewer than this many epochs.
  localparam int unsigned LoopEpochWidth = 16;

  // fields of a mailbox entry that the loops read
  typedef struct packed {
    logic [LoopEpochWidth-1:0] epoch;
    logic [31:0] carr_fcw_next;
    logic [31:0] code_fcw_next;
    gen_t gen;
    dump_align_t align;
    sums_t sums;
  } mbox_loop_t;

  // snapshot of one slot on the TIC sample
  typedef struct packed {
    chip_t chip;
    logic [31:0] code_frac;
    logic [31:0] epoch;
    logic signed [31:0] carr_cycles;
    logic [31:0] carr_phase;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    logic slewing;
    logic loop_mode;
  } snap_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
    snap_t snap;
  } snap_wr_t;

  // per-channel state seen by the command path and the status window
  typedef struct packed {
    logic open;
    logic loop_mode;
    logic pending;
    logic slewing;
    logic restart;
    gen_t gen;
    logic [31:0] epoch;
    logic [31:0] applied_epoch;
    logic [15:0] replaced;
    logic [15:0] lost;
    rx_time_t start;
    logic signed [31:0] slew_left;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
  } chan_status_t;

  // loops
  localparam int unsigned LoopCoefs = 8;

  typedef struct packed {
    logic [31:0] ctrl;
    logic [LoopCoefs-1:0][31:0] coef;
  } loop_cfg_t;

  typedef struct packed {
    logic valid;
    chan_t chan;
    gen_t gen;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    logic coh_valid;
    coh_e coh;
    logic sec_valid;
    sec_t sec_offset;
  } loop_post_t;

  // packed in the order of the LOOP_STATUS register, cn0 in the low bits
  typedef struct packed {
    logic [4:0] rsvd;
    logic pilot_inv;
    logic [4:0] bit_phase;
    logic fll_on;
    logic sec_sync;
    logic bit_sync;
    logic code_lock;
    logic phase_lock;
    logic [15:0] cn0;
  } loop_status_t;

  // records
  typedef enum logic [3:0] {
    RecNone = 4'd0,
    RecDump = 4'd1,
    RecMeas = 4'd2,
    RecAcq  = 4'd3,
    RecMark = 4'd4
  } rec_type_e;

  localparam int unsigned RecBeats = 8;
  localparam int unsigned RecTypes = 4;

  typedef struct packed {
    logic [31:0] word;
    logic [15:0] seq;
    logic [5:0] flags;
    chan_t chan;
    rec_type_e rtype;
  } rec_hdr_t;

  typedef logic [RecBeats-1:0][63:0] record_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [7:0] count;
    record_t data;
  } rec_stream_t;

  // A record source is read by beat. While valid is high the host may read any beat of the head
  // record, also in the cycle of ready, and gets it RecReadLatency cycles after the read. A beat
  // read in the cycle of ready still belongs to the record that ready takes.
  localparam int unsigned RecReadLatency = 2;
  localparam int unsigned BeatWidth = $clog2(RecBeats);
  typedef logic [BeatWidth-1:0] beat_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [7:0] count;
  } rec_meta_t;

  typedef struct packed {
    logic  valid;
    beat_t beat;
  } beat_rd_t;

  // loop status is read by channel and arrives LoopStatusLatency cycles after the select
  localparam int unsigned LoopStatusLatency = 1;

  // Channel status is read one word at a time, by channel and by the word index of its window,
  // and arrives ChanStatusLatency cycles after the select.
  localparam int unsigned ChanStatusLatency = 1;
  localparam int unsigned StatusWordWidth = 4;
  typedef logic [StatusWordWidth-1:0] status_word_t;

  // Unit registers sit on one bus from the host, addressed by the word address of the register
  // map. A write takes effect at the end of its cycle, and a read returns its word
  // RegReadLatency cycles later.
  localparam int unsigned RegAddrWidth = 7;
  localparam int unsigned RegReadLatency = 1;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;

  typedef struct packed {
    logic        write;
    logic        read;
    reg_addr_t   addr;
    logic [31:0] wdata;
  } reg_req_t;

  function automatic reg_addr_t reg_word(logic [15:0] addr);
    return reg_addr_t'(addr >> 2);
  endfunction

  localparam int unsigned MarkFlagTic = 0;
  localparam int unsigned MarkFlagPps = 1;
  localparam int unsigned AcqFlagLast = 0;
  localparam int unsigned AcqFlagAbort = 1;

  // time and PPS configuration
  typedef struct packed {
    logic [31:0] period;
    rx_time_t start;
    logic [31:0] pps_offset;
    logic [15:0] pps_offset_frac;
    logic [31:0] pps_width;
    logic [15:0] pps_tics;
  } tic_cfg_t;

  typedef struct packed {
    rx_time_t   rx_time;
    logic [7:0] cycle;
  } mark_t;

  localparam int unsigned SyncStages = 2;
  localparam int unsigned PpsLatency = 4;

  // acquisition
  typedef struct packed {
    band_e band;
    logic [3:0] shift;
    logic [1:0] coh;
    logic [2:0] ncoh;
    logic capture;
    logic [9:0] g2_init;
    logic [31:0] dopp_start;
    logic [31:0] dopp_step;
    logic [6:0] dopp_count;
  } acq_cfg_t;

  typedef struct packed {
    logic busy;
    logic capturing;
    logic snapshot_valid;
    rx_time_t capture_start;
    logic [31:0] search_cycles;
  } acq_status_t;

  // histograms
  localparam int unsigned HistBins = 16;

  // host commands
  typedef enum logic [3:0] {
    OpNop      = 4'd0,
    OpOpen     = 4'd1,
    OpClose    = 4'd2,
    OpSteer    = 4'd3,
    OpLoops    = 4'd4,
    OpTic      = 4'd5,
    OpAcq      = 4'd6,
    OpAcqAbort = 4'd7
  } op_e;

  typedef enum logic [3:0] {
    ErrNone     = 4'd0,
    ErrOpcode   = 4'd1,
    ErrChannel  = 4'd2,
    ErrClosed   = 4'd3,
    ErrLoopMode = 4'd4,
    ErrBuild    = 4'd5,
    ErrBusy     = 4'd6,
    ErrArgument = 4'd7
  } cmd_err_e;

  // status bits
  localparam int unsigned StRecord = 0;
  localparam int unsigned StRingError = 1;
  localparam int unsigned StRingDrop = 2;
  localparam int unsigned StCmdError = 3;
  localparam int unsigned StOverrun = 4;
  localparam int unsigned StTic = 5;
  localparam int unsigned StMark = 6;
  localparam int unsigned StAcqDone = 7;
  localparam int unsigned StAgc = 8;
  localparam int unsigned StTicSkip = 9;
  localparam int unsigned StDumpLost = 10;
  localparam int unsigned NumStatus = 11;

  // register map, byte addresses
  localparam int unsigned ApbAddrWidth = 16;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqEnable = 16'h000C;
  localparam logic [15:0] RegCmd = 16'h0010;
  localparam logic [15:0] RegCmdErr = 16'h0014;
  localparam logic [15:0] RegRxTimeLo = 16'h0018;
  localparam logic [15:0] RegRxTimeHi = 16'h001C;
  localparam logic [15:0] RegRingBaseLo = 16'h0020;
  localparam logic [15:0] RegRingBaseHi = 16'h0024;
  localparam logic [15:0] RegRingSize = 16'h0028;
  localparam logic [15:0] RegRingWr = 16'h002C;
  localparam logic [15:0] RegRingRd = 16'h0030;
  localparam logic [15:0] RegCoalThreshold = 16'h0034;
  localparam logic [15:0] RegCoalTimeout = 16'h0038;
  localparam logic [15:0] RegDropDump = 16'h0040;
  localparam logic [15:0] RegDropMeas = 16'h0044;
  localparam logic [15:0] RegDropAcq = 16'h0048;
  localparam logic [15:0] RegDropMark = 16'h004C;
  localparam logic [15:0] RegOverruns = 16'h0050;

  localparam logic [15:0] RegTicPeriod = 16'h0080;
  localparam logic [15:0] RegTicStartLo = 16'h0084;
  localparam logic [15:0] RegTicStartHi = 16'h0088;
  localparam logic [15:0] RegPpsOffset = 16'h008C;
  localparam logic [15:0] RegPpsOffsetFrac = 16'h0090;
  localparam logic [15:0] RegPpsWidth = 16'h0094;
  localparam logic [15:0] RegPpsTics = 16'h0098;
  localparam logic [15:0] RegTicCount = 16'h009C;
  localparam logic [15:0] RegTicSkipped = 16'h00A0;
  localparam logic [15:0] RegMarkCount = 16'h00A4;
  localparam logic [15:0] RegMarkOverrun = 16'h00A8;

  localparam logic [15:0] RegAcqCfg = 16'h00C0;
  localparam logic [15:0] RegAcqG2 = 16'h00C4;
  localparam logic [15:0] RegAcqDoppStart = 16'h00C8;
  localparam logic [15:0] RegAcqDoppStep = 16'h00CC;
  localparam logic [15:0] RegAcqDoppCount = 16'h00D0;
  localparam logic [15:0] RegAcqStatus = 16'h00D4;
  localparam logic [15:0] RegAcqCapLo = 16'h00D8;
  localparam logic [15:0] RegAcqCapHi = 16'h00DC;
  localparam logic [15:0] RegAcqCycles = 16'h00E0;

  localparam logic [15:0] RegChSig = 16'h0100;
  localparam logic [15:0] RegChCode0 = 16'h0104;
  localparam logic [15:0] RegChCode1 = 16'h0108;
  localparam logic [15:0] RegChCode2 = 16'h010C;
  localparam logic [15:0] RegChCodeLen = 16'h0110;
  localparam logic [15:0] RegChShortLen = 16'h0114;
  localparam logic [15:0] RegChNhData = 16'h0118;
  localparam logic [15:0] RegChNhPilot = 16'h011C;
  localparam logic [15:0] RegChHalfSpacing = 16'h0120;
  localparam logic [15:0] RegChCarrFcw = 16'h0124;
  localparam logic [15:0] RegChCodeFcw = 16'h0128;
  localparam logic [15:0] RegChSlewChips = 16'h012C;
  localparam logic [15:0] RegChSlewFrac = 16'h0130;
  localparam logic [15:0] RegChCoh = 16'h0134;
  localparam logic [15:0] RegLoopCtrl = 16'h0140;
  localparam logic [15:0] RegLoopCoef0 = 16'h0144;

  localparam logic [15:0] RegAgcWindow = 16'h0200;
  localparam logic [15:0] RegAgcStatus = 16'h0204;
  localparam logic [15:0] RegAgcHist = 16'h0300;

  localparam logic [15:0] RegChanBase = 16'h1000;
  localparam int unsigned ChanStride = 32'h0000_0040;
  localparam logic [5:0] ChState = 6'h00;
  localparam logic [5:0] ChEpoch = 6'h04;
  localparam logic [5:0] ChAppliedEpoch = 6'h08;
  localparam logic [5:0] ChReplaced = 6'h0C;
  localparam logic [5:0] ChStartLo = 6'h10;
  localparam logic [5:0] ChStartHi = 6'h14;
  localparam logic [5:0] ChSlewLeft = 6'h18;
  localparam logic [5:0] ChLoopStatus = 6'h1C;
  localparam logic [5:0] ChCarrFcw = 6'h20;
  localparam logic [5:0] ChCodeFcw = 6'h24;
  localparam logic [5:0] ChLost = 6'h28;

  function automatic status_word_t status_index(logic [5:0] offset);
    return status_word_t'(offset >> 2);
  endfunction

  // one word of the channel window, zero for the loop status word that the loops answer
  function automatic logic [31:0] chan_status_word(chan_status_t status, status_word_t word);
    logic [31:0] data;
    data = '0;
    unique case (word)
      status_index(
          ChState
      ): begin
        data = {
          16'h0000,
          status.gen,
          3'b000,
          status.restart,
          status.slewing,
          status.pending,
          status.loop_mode,
          status.open
        };
      end
      status_index(ChEpoch):        data = status.epoch;
      status_index(ChAppliedEpoch): data = status.applied_epoch;
      status_index(ChReplaced):     data = {16'h0000, status.replaced};
      status_index(ChStartLo):      data = status.start[31:0];
      status_index(ChStartHi):      data = status.start[63:32];
      status_index(ChSlewLeft):     data = status.slew_left;
      status_index(ChCarrFcw):      data = status.carr_fcw;
      status_index(ChCodeFcw):      data = status.code_fcw;
      status_index(ChLost):         data = {16'h0000, status.lost};
      default:                      data = '0;
    endcase
    return data;
  endfunction

  localparam logic [15:0] IdMagic = 16'hC9A5;
  localparam logic [7:0] IdVersion = 8'h01;

endpackage
