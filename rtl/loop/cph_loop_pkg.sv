package cph_loop_pkg;

  import cph_pkg::*;

  // loop_cfg_t ctrl fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlSigLsb = 1;
  localparam int unsigned CtrlKeepFll = 3;
  localparam int unsigned CtrlSyncEnable = 4;
  localparam int unsigned CtrlCohLsb = 5;
  localparam int unsigned CtrlShiftLsb = 8;
  localparam int unsigned CtrlBlockLsb = 12;
  localparam int unsigned CtrlSmoothLsb = 16;
  localparam int unsigned CtrlDllIntLsb = 20;
  localparam int unsigned CtrlLockLsb = 24;

  // coefficient slots
  localparam int unsigned CoefPllAcc = 0;
  localparam int unsigned CoefPllFreq = 1;
  localparam int unsigned CoefPllProp = 2;
  localparam int unsigned CoefFllAcc = 3;
  localparam int unsigned CoefFllFreq = 4;
  localparam int unsigned CoefDll = 5;
  localparam int unsigned CoefAid = 6;
  localparam int unsigned CoefCodeBase = 7;

  localparam int unsigned ErrWidth = 16;
  localparam int unsigned MaxBlockShift = 7;

  // fractional bits of the discriminator outputs and integrators
  localparam int unsigned PhaseFrac = 14;
  localparam int unsigned DllFrac = 15;
  localparam int unsigned AmpFrac = 8;
  localparam int unsigned FreqFrac = 8;
  localparam int unsigned AccFrac = 16;
  localparam int unsigned AidShift = 6;

  // the code rate is summed in 2^-CodeFrac FCW, so the aid needs no rounding of its own
  localparam int unsigned CodeFrac = FreqFrac + AidShift;

  // dll integrator products carry IntGuard bits below 2^-8 FCW into its error-fed rounding
  localparam int unsigned IntGuard = 8;
  localparam int unsigned MaxIntShift = 15;
  localparam int unsigned IntRemWidth = MaxIntShift + IntGuard;

  // block sums of |I| and of I^2 + Q^2 over at most 2^MaxBlockShift dumps
  localparam int unsigned SumAmpWidth = 15 + MaxBlockShift;
  localparam int unsigned PowerWidth = 31;
  localparam int unsigned SumPowerWidth = PowerWidth + MaxBlockShift;

  // pre-long factor of a coefficient, unsigned in 2^-FactorFrac
  localparam int unsigned FactorWidth = 11;
  localparam int unsigned FactorFrac = 8;

  // synchronization thresholds
  localparam int unsigned BitSyncCount = 16;
  localparam int unsigned BitSyncOther = 8;

  // a bin reaching BitSyncCount decides, so a bin holds at most one less
  localparam int unsigned HistWidth = $clog2(BitSyncCount);

  // phase lock held over this many 20-epoch periods before L5 posts the long length
  localparam int unsigned LockAgeWidth = 7;
  localparam int unsigned LockSettle = 75;

  // L5 Q5 Neuman-Hofman code, bit j is chip j
  localparam logic [SecPeriod-1:0] Nh20 = 20'h72B20;

  typedef logic signed [ErrWidth-1:0] err_t;

  // coherent length in epochs
  function automatic logic [7:0] coh_epochs(coh_e coh);
    unique case (coh)
      Coh2: return 8'd2;
      Coh4: return 8'd4;
      Coh5: return 8'd5;
      Coh10: return 8'd10;
      Coh20: return 8'd20;
      default: return 8'd1;
    endcase
  endfunction

  // value times the coherent length, by shifts and adds, five bits wider than a 32-bit operand
  function automatic logic [36:0] times_length(logic [36:0] value, coh_e coh);
    unique case (coh)
      Coh2: return value <<< 1;
      Coh4: return value <<< 2;
      Coh5: return (value <<< 2) + value;
      Coh10: return (value <<< 3) + (value <<< 1);
      Coh20: return (value <<< 4) + (value <<< 2);
      default: return value;
    endcase
  endfunction

  // unsigned value times the coherent length, saturated to width bits
  function automatic logic [31:0] times_length_sat(logic [31:0] value, coh_e coh,
                                                   int unsigned width);
    logic [36:0] product;
    product = times_length(37'(value), coh);
    return ((product >> width) != '0) ? 32'((37'd1 << width) - 37'd1) : 32'(product);
  endfunction

  // mant 2^-shift, with mant in [2^14, 2^15)
  typedef struct packed {
    logic [15:0] mant;
    logic [5:0] shift;
  } ratio_t;

  // evaluated on constants only, for the tables of the seed
  function automatic ratio_t ratio_of(longint unsigned num, longint unsigned den);
    longint unsigned mant;
    for (int shift = 0; shift < 48; shift++) begin
      mant = ((num << shift) + den / 2) / den;
      if (mant >= 64'd16384) begin
        return '{mant: 16'(mant), shift: 6'(shift)};
      end
    end
    return '0;
  endfunction

  typedef struct packed {
    logic [FactorWidth-1:0] factor;
    logic [4:0] shift;
    logic signed [15:0] mant;
  } coef_t;

  typedef struct packed {
    logic signed [31:0] acc;
    logic signed [31:0] freq;
    logic signed [31:0] code_off;
    logic signed [7:0] carr_rem;
    logic signed [CodeFrac-1:0] code_rem;
    logic [IntRemWidth-1:0] int_rem;
    logic [23:0] amp;
    logic [23:0] quad;
    logic [31:0] power;
    logic [PowerWidth-1:0] noise;
    logic [SumAmpWidth-1:0] sum_amp;
    logic [SumPowerWidth-1:0] sum_power;
    logic [MaxBlockShift-1:0] block_count;
    logic [15:0] angle;
    logic have_prev;
    logic prev_sign;
    logic [LoopEpochWidth-1:0] last_epoch;
    sec_t bin;
    logic [LockAgeWidth-1:0] lock_age;
    logic [SecPeriod-1:0][HistWidth-1:0] hist;
    logic [SecPeriod-1:0] window;
    logic [4:0] window_fill;
    sec_t sec_off;
    sec_t sec_target;
    logic long_posted;
    logic long_sums;
    logic polarity;
    logic [15:0] cn0;
    logic phase_lock;
    logic code_lock;
    logic bit_sync;
    logic sec_sync;
    logic fll_on;
    logic [4:0] bit_phase;
  } loop_state_t;

  // core sequence and multiplier tags
  typedef enum logic [5:0] {
    CoreIdle,
    CoreLoad,
    CoreSquare,
    CoreSquareWait,
    CoreSeedAmp,
    CoreSeedPower,
    CoreSeedPowerLow,
    CoreSeedAid,
    CoreSeedAidLow,
    CoreSeedWait,
    CoreSeedDiff,
    CoreSeedSet,
    CoreSmoothDelta,
    CoreSmoothApply,
    CoreDivPhase,
    CoreWaitPhase,
    CoreDllDen,
    CoreWaitDll,
    CoreLock,
    CoreFll,
    CoreSyncUpdate,
    CoreSyncPost,
    CoreBlock,
    CoreBlockMul,
    CoreBlockFrac,
    CoreBlockWait,
    CoreBlockNoise,
    CoreBlockLog,
    CoreBlockDiff,
    CoreBlockWaitDb,
    CoreBlockDb,
    CoreFilterMul,
    CoreFilterWait,
    CoreAccPll,
    CoreAccFll,
    CoreFreqAcc,
    CoreFreqPll,
    CoreFreqFll,
    CoreCarrSum,
    CoreCarrRound,
    CoreAidMul,
    CoreAidLow,
    CoreAidWait,
    CoreCodeDll,
    CoreCodeTerm,
    CoreCodeRound,
    CoreCodeBase,
    CoreDone
  } core_state_e;

  typedef enum logic [4:0] {
    TagPromptI,
    TagPromptQ,
    TagEarlyI,
    TagEarlyQ,
    TagLateI,
    TagLateQ,
    TagAid,
    TagAmp,
    TagSignal,
    TagSignalFrac,
    TagDb,
    TagPllAcc,
    TagPllFreq,
    TagPllProp,
    TagFllAcc,
    TagFllFreq,
    TagDll,
    TagDllInt,
    TagScalePllAcc,
    TagScalePllFreq,
    TagScalePllProp,
    TagScaleFllAcc,
    TagScaleFllFreq,
    TagScaleDll,
    TagScaleDllInt,
    TagAidLow,
    TagSeedPower,
    TagSeedPowerLow
  } mul_tag_e;

  typedef struct packed {
    logic valid;
    mul_tag_e tag;
    logic signed [15:0] a;
    logic signed [15:0] b;
    logic [5:0] shift;
  } mul_req_t;

endpackage
