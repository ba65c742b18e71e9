package cph_aj_pkg;

  // frame and latency
  localparam int unsigned NumBands = 3;
  localparam int unsigned NumSections = 3;
  localparam int unsigned NumNotches = NumBands * NumSections;
  localparam int unsigned CyclesPerSample = 9;
  localparam int unsigned Latency = 15;
  localparam int unsigned OutDelay = 6;
  localparam int unsigned StatsLatchCycles = 24;
  localparam int unsigned MaxPre = 8;

  // stage positions, in samples behind the frame
  localparam int unsigned EntryLag = 1;
  localparam int unsigned DecisionLag = 10;
  localparam int unsigned NotchLag = 11;
  localparam int unsigned QuantLag = Latency;

  typedef logic [63:0] index_t;
  typedef logic [1:0] band_t;
  typedef logic [3:0] section_t;

  // sample formats
  localparam int unsigned AdcWidth = 12;
  localparam int unsigned NotchWidth = 16;
  localparam int unsigned NotchFrac = 3;
  localparam int unsigned OutWidth = 4;

  typedef struct packed {
    logic signed [AdcWidth-1:0] i;
    logic signed [AdcWidth-1:0] q;
  } adc_iq_t;

  typedef struct packed {
    logic signed [NotchWidth-1:0] i;
    logic signed [NotchWidth-1:0] q;
  } notch_iq_t;

  typedef struct packed {
    logic signed [OutWidth-1:0] i;
    logic signed [OutWidth-1:0] q;
  } out_iq_t;

  // dc removal and blanker
  localparam int unsigned DcWidth = 28;
  localparam int unsigned DcFrac = 16;
  localparam int unsigned EnvWidth = 12;
  localparam int unsigned FloorWidth = 20;
  localparam int unsigned FloorFrac = 8;
  localparam logic [FloorWidth-1:0] FloorFullScale = 20'hFFF00;
  localparam int unsigned RunWidth = 16;
  localparam int unsigned ExtendWidth = 8;
  localparam int unsigned PulseHoldoff = 32;

  typedef struct packed {
    adc_iq_t sample;
    logic blank;
  } blank_out_t;

  // notch section state
  localparam int unsigned ZeroWidth = 26;
  localparam int unsigned ZeroFrac = 24;
  localparam int unsigned ZeroProductWidth = 18;
  localparam int unsigned EnvelopeWidth = 28;
  localparam int unsigned EnvelopeFrac = 15;
  localparam int unsigned DwellWidth = 16;

  typedef struct packed {
    logic signed [ZeroWidth-1:0] i;
    logic signed [ZeroWidth-1:0] q;
  } zero_t;

  localparam int unsigned PredictorWidth = 24;
  localparam int unsigned PredictorFrac = 11;

  typedef struct packed {
    logic signed [PredictorWidth-1:0] i;
    logic signed [PredictorWidth-1:0] q;
  } predictor_t;

  typedef struct packed {
    zero_t z;
    predictor_t t;
    notch_iq_t t2;
    notch_iq_t v1;
    logic [EnvelopeWidth-1:0] ain;
    logic [EnvelopeWidth-1:0] aout;
    logic en;
    logic [DwellWidth-1:0] dwell;
  } section_state_t;

  typedef struct packed {
    notch_iq_t sample;
    logic blank;
  } notch_out_t;

  // section 0 of a band as handed to the blanker, with the parity of the frame that wrote each part
  typedef struct packed {
    logic signed [ZeroProductWidth-1:0] i;
    logic signed [ZeroProductWidth-1:0] q;
  } rounded_zero_t;

  typedef struct packed {
    rounded_zero_t z;
    logic en;
    logic z_parity;
    logic en_parity;
  } first_section_t;

  typedef struct packed {
    notch_iq_t sample;
    logic blank;
    logic prev_en;
  } section_in_t;

  typedef struct packed {
    logic valid;
    logic engage;
    section_t section;
    zero_t z;
    index_t index;
  } notch_event_t;

  // predictor filter arithmetic, common to the notch sections and the blanker
  localparam int unsigned CoefFrac = 16;
  localparam int unsigned CoefRound = ZeroFrac - CoefFrac;
  localparam int unsigned TapRound = PredictorFrac - NotchFrac;
  localparam int unsigned FilterProductWidth = ZeroProductWidth + NotchWidth;
  localparam int unsigned RoundSumWidth = FilterProductWidth + 2;
  localparam int unsigned PredRound = CoefFrac;
  localparam int unsigned FeedbackRound = CoefFrac - TapRound;
  localparam int unsigned PredWideWidth = RoundSumWidth - PredRound;
  localparam int unsigned FeedbackWidth = RoundSumWidth - FeedbackRound;
  localparam int unsigned ErrorWidth = FeedbackWidth + 1;
  localparam int unsigned PredictorSumWidth = ErrorWidth + 1;

  localparam logic signed [RoundSumWidth-1:0] PredHalf = RoundSumWidth'(1 << (PredRound - 1));
  localparam logic signed [RoundSumWidth-1:0] FeedbackHalf =
      RoundSumWidth'(1 << (FeedbackRound - 1));
  localparam logic signed [NotchWidth-1:0] SampleMax = {1'b0, {(NotchWidth - 1) {1'b1}}};
  localparam logic signed [NotchWidth-1:0] SampleMin = {1'b1, {(NotchWidth - 1) {1'b0}}};

  typedef struct packed {
    logic signed [FeedbackWidth-1:0] i;
    logic signed [FeedbackWidth-1:0] q;
  } feedback_t;

  typedef struct packed {
    logic signed [ErrorWidth-1:0] i;
    logic signed [ErrorWidth-1:0] q;
  } error_t;

  typedef struct packed {
    logic [NotchWidth-1:0] i;
    logic [NotchWidth-1:0] q;
  } magnitude_t;

  function automatic logic signed [ZeroProductWidth-1:0] round_coef(
      logic signed [ZeroWidth-1:0] value);
    logic signed [ZeroWidth-CoefRound:0] rounded;
    rounded = (ZeroWidth - CoefRound + 1)'(value >>> CoefRound) +
        $signed((ZeroWidth - CoefRound + 1)'(value[CoefRound-1]));
    if (rounded[ZeroWidth-CoefRound] == rounded[ZeroWidth-CoefRound-1]) begin
      return rounded[ZeroProductWidth-1:0];
    end
    return {rounded[ZeroWidth-CoefRound], {(ZeroProductWidth - 1) {!rounded[ZeroWidth-CoefRound]}}};
  endfunction

  function automatic logic signed [NotchWidth-1:0] saturate_sample(
      logic signed [PredWideWidth-1:0] value);
    if (value[PredWideWidth-1:NotchWidth-1] == '0 || value[PredWideWidth-1:NotchWidth-1] == '1) begin
      return value[NotchWidth-1:0];
    end
    return value[PredWideWidth-1] ? SampleMin : SampleMax;
  endfunction

  function automatic logic signed [NotchWidth-1:0] round_tap(
      logic signed [PredictorWidth-1:0] value);
    logic signed [PredictorWidth-TapRound:0] rounded;
    rounded = (PredictorWidth - TapRound + 1)'(value >>> TapRound) +
        $signed((PredictorWidth - TapRound + 1)'(value[TapRound-1]));
    return saturate_sample(PredWideWidth'(rounded));
  endfunction

  function automatic logic signed [PredictorWidth-1:0] saturate_predictor(
      logic signed [PredictorSumWidth-1:0] value);
    if (value[PredictorSumWidth-1:PredictorWidth-1] == '0 ||
        value[PredictorSumWidth-1:PredictorWidth-1] == '1) begin
      return value[PredictorWidth-1:0];
    end
    return {value[PredictorSumWidth-1], {(PredictorWidth - 1) {!value[PredictorSumWidth-1]}}};
  endfunction

  function automatic logic [NotchWidth-1:0] sample_magnitude(logic signed [NotchWidth-1:0] value);
    return value[NotchWidth-1] ? NotchWidth'(-value) : value;
  endfunction

  function automatic logic [NotchWidth-1:0] sample_envelope(magnitude_t value);
    logic [NotchWidth-1:0] i_larger;
    logic [NotchWidth-1:0] q_larger;
    i_larger = value.i + (value.q >> 1);
    q_larger = value.q + (value.i >> 1);
    return (value.i >= value.q) ? i_larger : q_larger;
  endfunction

  // gain
  localparam int unsigned GainWidth = 8;
  localparam logic [GainWidth-1:0] GainMantissa[16] = '{
      8'd128, 8'd134, 8'd140, 8'd146, 8'd152, 8'd159, 8'd166, 8'd173,
      8'd181, 8'd189, 8'd197, 8'd206, 8'd215, 8'd225, 8'd235, 8'd245
  };

  // band configuration, staged and committed per band
  typedef struct packed {
    logic gain_loop;
    logic [NumSections-1:0] notch_en;
    logic clip_blank;
    logic fixed_mode;
    logic blank_en;
    logic dc_en;
  } band_ctrl_t;

  typedef struct packed {
    band_ctrl_t ctrl;
    logic [4:0] dc_shift;
    logic [7:0] factor;
    logic [11:0] fixed_threshold;
    logic [3:0] floor_shift;
    logic [3:0] pre;
    logic [7:0] post;
    logic [15:0] max_run;
    logic [3:0] pole_shift;
    logic [3:0] mu_shift;
    logic [3:0] pow_shift;
    logic [7:0] engage_ratio;
    logic [7:0] release_ratio;
    logic [15:0] min_dwell;
    logic [7:0] gain;
    logic [3:0] gain_window;
    logic [2:0] mag_threshold;
    logic [7:0] target;
  } band_cfg_t;

  localparam band_cfg_t BandCfgReset = '{
      ctrl: '{
          gain_loop: 1'b1,
          notch_en: 3'b111,
          clip_blank: 1'b1,
          fixed_mode: 1'b0,
          blank_en: 1'b1,
          dc_en: 1'b1
      },
      dc_shift: 5'd16,
      factor: 8'h38,
      fixed_threshold: 12'd2000,
      floor_shift: 4'd8,
      pre: 4'd8,
      post: 8'd40,
      max_run: 16'd1024,
      pole_shift: 4'd6,
      mu_shift: 4'd10,
      pow_shift: 4'd10,
      engage_ratio: 8'h30,
      release_ratio: 8'h20,
      min_dwell: 16'd4096,
      gain: 8'd160,
      gain_window: 4'd10,
      mag_threshold: 3'd4,
      target: 8'd41
  };

  // statistics window, as a shift of the sample count
  localparam logic [4:0] WindowMin = 5'd8;
  localparam logic [4:0] WindowMax = 5'd24;

  function automatic logic [4:0] clamp_shift(logic [4:0] value, logic [4:0] low, logic [4:0] high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic logic [4:0] clamp_window(logic [4:0] value);
    return clamp_shift(value, WindowMin, WindowMax);
  endfunction

  // frame control from the register block, valid from the cycle after frame_i
  typedef struct packed {
    logic [NumBands-1:0] commit;
    logic [NumBands-1:0] load_gain;
    logic window_last;
    logic window_restart;
    logic [4:0] window_shift;
  } frame_ctrl_t;

  // per-band statistics of one window, held until the next window's end
  typedef struct packed {
    logic [31:0] in_power;
    logic [31:0] clipped;
  } in_stats_t;

  typedef struct packed {
    logic [31:0] blanked;
    logic [31:0] pulses;
  } blank_stats_t;

  typedef struct packed {
    logic [NumSections-1:0] engaged;
    zero_t [NumSections-1:0] z;
  } notch_stats_t;

  typedef struct packed {
    logic [31:0] notch_power;
    logic [31:0] out_power;
    logic [GainWidth-1:0] gain;
  } quant_stats_t;

  // register map, byte addresses
  localparam int unsigned ApbAddrWidth = 12;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegIrqEnable = 12'h008;
  localparam logic [11:0] RegCommit = 12'h00C;
  localparam logic [11:0] RegStatsWindow = 12'h010;
  localparam logic [11:0] RegBlankFracThreshold = 12'h014;
  localparam logic [11:0] RegOutIndexLo = 12'h018;
  localparam logic [11:0] RegOutIndexHi = 12'h01C;
  localparam logic [11:0] RegStatsSeq = 12'h020;
  localparam logic [11:0] RegStatsIndexLo = 12'h024;
  localparam logic [11:0] RegStatsIndexHi = 12'h028;

  localparam logic [11:0] RegBandBase = 12'h100;
  localparam logic [11:0] RegStatsBase = 12'h200;
  localparam logic [11:0] RegEventBase = 12'h300;
  localparam int unsigned BandStride = 'h40;
  localparam int unsigned EventStride = 'h20;

  localparam logic [5:0] BandCtrl = 6'h00;
  localparam logic [5:0] BandDc = 6'h04;
  localparam logic [5:0] BandBlankThreshold = 6'h08;
  localparam logic [5:0] BandBlankExtend = 6'h0C;
  localparam logic [5:0] BandNotch = 6'h10;
  localparam logic [5:0] BandNotchDwell = 6'h14;
  localparam logic [5:0] BandGain = 6'h18;
  localparam logic [5:0] BandGainLoop = 6'h1C;
  localparam logic [5:0] BandState = 6'h20;

  localparam logic [5:0] StatsInPower = 6'h00;
  localparam logic [5:0] StatsClipped = 6'h04;
  localparam logic [5:0] StatsBlanked = 6'h08;
  localparam logic [5:0] StatsPulses = 6'h0C;
  localparam logic [5:0] StatsNotchPower = 6'h10;
  localparam logic [5:0] StatsOutPower = 6'h14;
  localparam logic [5:0] StatsGainState = 6'h18;
  localparam logic [5:0] StatsZeroBase = 6'h1C;

  localparam logic [4:0] EventState = 5'h00;
  localparam logic [4:0] EventZeroI = 5'h04;
  localparam logic [4:0] EventZeroQ = 5'h08;
  localparam logic [4:0] EventIndexLo = 5'h0C;
  localparam logic [4:0] EventIndexHi = 5'h10;

  // status bits
  localparam int unsigned StStatsReady = 0;
  localparam int unsigned StEngage = 1;
  localparam int unsigned StRelease = 2;
  localparam int unsigned StBlankFrac = 3;
  localparam int unsigned StOverrun = 4;
  localparam int unsigned StContinuous = 5;
  localparam int unsigned NumStatus = 6;

  localparam logic [15:0] IdMagic = 16'hC9A7;
  localparam logic [7:0] IdVersion = 8'h01;

endpackage
