`timescale 1ns / 1ps

module tb_loop;

  import cph_pkg::*;

  localparam int NumEngines = 4;
  localparam int NumChannels = NumEngines * NumSlots;
  localparam int NoiseDepth = 1 << 21;
  localparam int SumsPerDump = 6;
  localparam real SampleRate = 40.0e6;
  localparam real EpochSamples = 40000.0;
  localparam real Period = 1.0e-3;
  localparam real TwoPi = 6.283185307179586;
  localparam real Fcw = 4294967296.0;
  localparam logic [SecPeriod-1:0] Nh20 = 20'h72B20;
  localparam logic [9:0] Nh10 = 10'h2B0;
  localparam logic [SecPeriod-1:0] NhData = {Nh10, Nh10};

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // settings written by the cocotb test
  logic rst_n;
  logic start;
  logic done;
  logic load_noise;
  int epochs;
  int channels;
  int sig_mode;
  int amplitude_milli;
  int cn0_groups;
  int cn0_step_centi;
  int dopp_start_mhz;
  int dopp_offset_mhz;
  int dopp_fine_nhz;
  int dopp_rate_mhz;
  int code_offset_milli;
  int phase_offset_milli;
  int data_on;
  int l5_data_on;
  int nh_on;
  int nh_base;
  int bit_base;
  int steer_on;
  int steer_carr_delta;
  int steer_code_delta;
  // coherent length code that the STEER at the start also sets, none when zero
  int steer_coh;
  // secondary index that the STEER at the start loads, none when negative
  int steer_sec[NumChannels];
  int hook_kind;
  int hook_ch;
  int hook_epoch;
  int hook_delay;
  int hook_steer_delta;
  // coherent length code that the STEERs of the hook and of py_steer_valid set, none when negative
  int hook_steer_coh;
  int record_on;
  int data_seed;
  int stress_ch;
  int stress_period;
  int skip_period;
  int skip_long;
  int idle_limit;
  int port_free;
  int hold_min[NumChannels];
  int hold_max[NumChannels];
  // gap window from epoch 0 (1), the first long-length post (2) or the first phase post (3)
  int gap_kind[NumChannels];
  int gap_from[NumChannels];
  int gap_len[NumChannels];
  int gap_step_milli[NumChannels];
  // A lost post is the seed post (1), the first post of the long length (2) or any post with a
  // chance of lose_permille in 1,000 (3) from epoch lose_from on. It is dropped, or replaced by the
  // channel's next post. With lose_odd set, posts of the long length stay lost until one would land
  // at an odd secondary index.
  int lose_kind[NumChannels];
  int lose_from[NumChannels];
  int lose_replace[NumChannels];
  int lose_odd[NumChannels];
  int lose_permille[NumChannels];
  // dumps hidden from the loops at random, skip_permille in 1,000
  int skip_permille[NumChannels];
  logic py_cfg_valid;
  chan_t py_cfg_chan;
  loop_cfg_t py_cfg;
  logic py_steer_valid;
  chan_t py_steer_chan;

  // results read by the cocotb test
  int burst_max;
  int burst_last;
  int posts;
  int missing_posts;
  int extra_posts;
  int bad_takes;
  int bad_coh;
  int seed_ok;
  int seed_bad;
  int hook_seen;
  int hook_posted;
  int hook_state_same;
  int hook_seed_ok;
  int sec_aligned;
  int port_waits;
  int stalled_epoch;
  int skipped;
  int replaced_of[NumChannels];
  int lost_at[NumChannels];
  int lost_count[NumChannels];
  int gap_base[NumChannels];
  int held_lost;
  int j_of[NumChannels];
  int t_of[NumChannels];
  int open_epochs[NumChannels];
  coh_e coh_now[NumChannels];
  coh_e coh_posted[NumChannels];
  // cycles and channels of the takes and posts of a run
  localparam int LogDepth = 4096;
  int take_cycle[LogDepth];
  int take_chan[LogDepth];
  int take_epoch[LogDepth];
  int post_cycle[LogDepth];
  int post_chan[LogDepth];
  int takes_logged;
  int posts_logged;

  // DUT
  logic [NumEngines-1:0] dump_valid;
  slot_t [NumEngines-1:0] dump_slot;
  chan_t take_sel;
  logic take;
  chan_t read_sel;
  logic read;
  logic read_ready;
  mbox_loop_t entry;
  gen_t [NumChannels-1:0] gen;
  logic cfg_valid;
  chan_t cfg_chan;
  loop_cfg_t cfg;
  loop_post_t post;
  chan_t [1:0] status_sel;
  loop_status_t [1:0] status_read;
  loop_status_t [NumChannels-1:0] status;

  cph_loop #(
    .NumEngines(NumEngines)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .dump_valid_i(dump_valid),
    .dump_slot_i(dump_slot),
    .take_ready_i(read_ready),
    .take_sel_o(read_sel),
    .take_o(read),
    .entry_i(entry),
    .gen_i(gen),
    .cfg_valid_i(cfg_valid),
    .cfg_chan_i(cfg_chan),
    .cfg_enable_i(cfg.ctrl[0]),
    .reg_i('0),
    .reg_rdata_o(),
    .post_o(post),
    .status_sel_i(status_sel),
    .status_o(status_read)
  );

  // Configurations go straight to the loop in the cycle of their command, in place of the staged
  // registers that the host writes, because the hooks below configure in any cycle.
  always @(cfg) begin
    force dut.cfg = cfg;
  end

  // The status seen by the checks is a copy swept through both read ports, half the channels
  // apart, so every entry is at most NumChannels / 2 + 1 cycles old.
  int sweep;
  chan_t [1:0] status_sel_q;

  always_comb begin
    status_sel[0] = chan_t'(sweep);
    status_sel[1] = chan_t'((sweep + NumChannels / 2) % NumChannels);
  end

  always @(posedge clk) begin
    sweep <= (sweep + 1) % NumChannels;
    status_sel_q <= status_sel;
    for (int p = 0; p < 2; p++) begin
      status[status_sel_q[p]] <= status_read[p];
    end
  end

  // correlator model state
  mbox_entry_t mbox[NumChannels];
  logic [NumChannels-1:0] mbox_flag;
  logic [NumChannels-1:0] loop_mode;
  loop_cfg_t cfg_saved[NumChannels];
  logic signed [15:0] noise[NoiseDepth];

  logic pend_valid[NumChannels];
  logic pend_loop[NumChannels];
  update_t pend[NumChannels];
  logic [31:0] carr_fcw[NumChannels];
  logic [31:0] code_fcw[NumChannels];
  logic [NumChannels-1:0] posted_now;
  logic [NumChannels-1:0] dumped;
  logic [NumChannels-1:0] seeding;
  logic [NumChannels-1:0] skip_now;
  real phase_err[NumChannels];
  real code_err[NumChannels];
  real freq_true[NumChannels];
  real rate_true;
  int epoch_now;
  int cycle;
  int last_post_cycle;
  int burst_start;
  int bit_value[NumChannels];
  int symbol_value[NumChannels];
  int unsigned random_state;
  real sum_pilot[NumChannels][SumsPerDump];
  real sum_data[NumChannels][SumsPerDump];
  real last_phase[NumChannels];
  real last_tau[NumChannels];
  int result_fd;
  logic [$bits(cph_loop_pkg::loop_state_t)-1:0] hook_state_before;

  // hook actions on the port
  logic hook_cfg_valid;
  chan_t hook_cfg_chan;
  loop_cfg_t hook_cfg;

  // LOOPS writes for a channel that never dumps, in one cycle of every stress_period on average
  // for 20 epochs from hook_epoch, meet the loop's own accesses to its RAM. The cycles are drawn
  // at random because a fixed period locks to the loop's own schedule after the first wait and
  // then never meets a commit.
  logic stress_cfg_valid;

  always @(negedge clk) begin
    stress_cfg_valid = stress_ch >= 0 && epoch_now >= hook_epoch && epoch_now < hook_epoch + 20 &&
        $urandom_range(stress_period - 1) == 0;
  end

  always @(posedge clk) begin
    if (dut.cfg_write && (dut.state_q == 3'd2 || dut.state_q == 3'd4)) begin
      port_waits <= port_waits + 1;
    end
  end

  assign cfg_valid = py_cfg_valid || hook_cfg_valid || stress_cfg_valid;
  assign cfg_chan = hook_cfg_valid ? hook_cfg_chan : stress_cfg_valid ? chan_t'(stress_ch) :
      py_cfg_chan;
  assign cfg = hook_cfg_valid ? hook_cfg : stress_cfg_valid ? cfg_saved[0] : py_cfg;
  // The mailbox is read a cycle before the loop takes the entry, and record reads hold the port
  // in bursts of several cycles. take and take_sel mark the cycle in which the loop captures the
  // entry, which is scrambled outside that cycle, so a copy taken at any other time shows.
  mbox_loop_t entry_q;
  int busy_left;

  function automatic mbox_loop_t loop_view(mbox_entry_t full);
    mbox_loop_t view;
    view.epoch = full.hdr.epoch[LoopEpochWidth-1:0];
    view.carr_fcw_next = full.hdr.carr_fcw_next;
    view.code_fcw_next = full.hdr.code_fcw_next;
    view.gen = full.hdr.gen;
    view.align = full.hdr.align;
    view.sums = full.sums;
    return view;
  endfunction

  always @(posedge clk) begin
    take <= read;
    take_sel <= read_sel;
    if (read) begin
      entry_q <= loop_view(mbox[read_sel]);
    end
    if (busy_left > 0) begin
      busy_left <= busy_left - 1;
    end else if (port_free == 0 && $urandom_range(63) == 0) begin
      busy_left <= 8;
    end
    read_ready <= busy_left <= 1;
  end

  always_comb entry = take ? entry_q : ~entry_q;

  initial begin
    done = 1'b0;
    dump_valid = '0;
    dump_slot = '0;
    hook_cfg_valid = 1'b0;
    stress_cfg_valid = 1'b0;
    hook_cfg_chan = '0;
    hook_cfg = '0;
    gen = '0;
    loop_mode = '0;
    mbox_flag = '0;
    cycle = 0;
    sweep = 0;
    status_sel_q = '0;
    status = '0;
    take = 1'b0;
    take_sel = '0;
    busy_left = 0;
    read_ready = 1'b1;
    takes_logged = 0;
    posts_logged = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // LOOPS commands bump the generation, and LOOPS off drops a pending loop post, as the
  // correlator does
  always @(posedge clk) begin
    if (!rst_n) begin
      loop_mode <= '0;
    end else if (cfg_valid) begin
      gen[cfg_chan] <= gen[cfg_chan] + 1'b1;
      loop_mode[cfg_chan] <= cfg.ctrl[0];
      if (cfg.ctrl[0]) begin
        cfg_saved[cfg_chan] <= cfg;
      end else if (pend_loop[cfg_chan]) begin
        pend_valid[cfg_chan] = 1'b0;
      end
    end
  end

  // Posts of a channel with a hold wait in a queue for hold_min to hold_max epochs each, and
  // become pending in order at the start of the epoch they are due. A post that falls due with a
  // later one is replaced before it lands, as a late post is in the correlator.
  localparam int HoldDepth = 16;
  localparam int NoGap = -1000000;
  loop_post_t held[NumChannels][HoldDepth];
  int held_due[NumChannels][HoldDepth];
  int held_count[NumChannels];
  int last_due[NumChannels];
  loop_post_t last_post[NumChannels];
  loop_post_t lost_post[NumChannels];
  logic [NumChannels-1:0] lost_waiting;
  logic [NumChannels-1:0] lose_done;
  int unsigned hold_state;
  int unsigned chance_state;

  function automatic int hold_draw(int ch);
    hold_state = hold_state * 32'd1664525 + 32'd1013904223;
    return hold_min[ch] + int'({16'd0, hold_state[31:16]}) % (hold_max[ch] - hold_min[ch] + 1);
  endfunction

  function automatic logic chance(int permille);
    chance_state = chance_state * 32'd1664525 + 32'd1013904223;
    return int'({16'd0, chance_state[31:16]}) % 1000 < permille;
  endfunction

  // the correlator's rules for a loop post written to the pending register
  function automatic void make_pending(loop_post_t p);
    if (p.gen == gen[p.chan] && loop_mode[p.chan] &&
        !(pend_valid[p.chan] && !pend_loop[p.chan])) begin
      if (pend_valid[p.chan]) replaced_of[p.chan]++;
      pend_valid[p.chan] = 1'b1;
      pend_loop[p.chan] = 1'b1;
      pend[p.chan].carr_fcw = p.carr_fcw;
      pend[p.chan].code_fcw = p.code_fcw;
      pend[p.chan].coh_valid = p.coh_valid;
      pend[p.chan].coh = p.coh;
      pend[p.chan].sec_valid = p.sec_valid;
      pend[p.chan].sec_phase = p.sec_offset;
    end
  endfunction

  function automatic logic losing(int ch, loop_post_t p, int due);
    int index;
    if (lose_kind[ch] == 3) return epoch_now >= lose_from[ch] && chance(lose_permille[ch]);
    if (lose_kind[ch] == 0 || lose_done[ch] || epoch_now < lose_from[ch]) return 1'b0;
    if (lose_kind[ch] == 1) return seeding[ch] && lost_count[ch] == 0;
    if (!p.coh_valid || p.coh == Coh1) return 1'b0;
    if (lost_count[ch] == 0) return 1'b1;
    index = p.sec_valid ? (due + int'(p.sec_offset)) % SecPeriod :
        (j_of[ch] + due - epoch_now) % SecPeriod;
    return lose_odd[ch] != 0 && index % 2 == 0;
  endfunction

  function automatic void hold_or_pend(int ch, loop_post_t p, int due);
    if (hold_max[ch] == 0) begin
      make_pending(p);
    end else if (held_count[ch] < HoldDepth) begin
      held[ch][held_count[ch]] = p;
      held_due[ch][held_count[ch]] = due;
      held_count[ch]++;
      last_due[ch] = due;
    end else begin
      held_lost++;
    end
  endfunction

  // takes and posts
  always @(posedge clk) begin
    if (take) begin
      if (!mbox_flag[take_sel]) begin
        bad_takes <= bad_takes + 1;
      end
      mbox_flag[take_sel] <= 1'b0;
    end
    if (post.valid) begin
      int ch;
      int due;
      ch = int'(post.chan);
      last_post_cycle <= cycle;
      posts <= posts + 1;
      if (posted_now[ch] || !dumped[ch]) begin
        extra_posts <= extra_posts + 1;
      end
      posted_now[ch] <= 1'b1;
      last_post[ch] = post;

      due = epoch_now + 1;
      if (hold_max[ch] > 0) begin
        due = epoch_now + 1 + hold_draw(ch);
        if (due < last_due[ch]) due = last_due[ch];
      end

      // A lost post that waits for replacement becomes pending just before the channel's next
      // post, which replaces it at once. A lost post that meets another lost post is replaced by it.
      if (losing(ch, post, due)) begin
        if (lost_waiting[ch]) replaced_of[ch]++;
        lost_post[ch] = post;
        lost_waiting[ch] = lose_replace[ch] != 0;
        if (lost_count[ch] == 0) lost_at[ch] = epoch_now;
        lost_count[ch]++;
      end else begin
        if (lost_count[ch] > 0) lose_done[ch] = 1'b1;
        if (lost_waiting[ch]) hold_or_pend(ch, lost_post[ch], due);
        lost_waiting[ch] = 1'b0;
        hold_or_pend(ch, post, due);

        // gap windows that start from the epoch where a post of the long length or a secondary
        // phase first becomes pending
        if (gap_base[ch] == NoGap && ((gap_kind[ch] == 2 && post.coh_valid && post.coh != Coh1) ||
                                      (gap_kind[ch] == 3 && post.sec_valid))) begin
          gap_base[ch] = due;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read && takes_logged < LogDepth) begin
      take_cycle[takes_logged] <= cycle;
      take_chan[takes_logged] <= int'(read_sel);
      take_epoch[takes_logged] <= epoch_now;
      takes_logged <= takes_logged + 1;
    end
    if (post.valid && posts_logged < LogDepth) begin
      post_cycle[posts_logged] <= cycle;
      post_chan[posts_logged] <= int'(post.chan);
      posts_logged <= posts_logged + 1;
    end
  end

  task automatic release_held(int k);
    for (int ch = 0; ch < channels; ch++) begin
      while (held_count[ch] > 0 && held_due[ch][0] <= k) begin
        make_pending(held[ch][0]);
        for (int n = 1; n < held_count[ch]; n++) begin
          held[ch][n-1] = held[ch][n];
          held_due[ch][n-1] = held_due[ch][n];
        end
        held_count[ch]--;
      end
    end
  endtask

  function automatic logic in_gap(int ch, int k);
    int first;
    if (gap_kind[ch] == 0 || gap_base[ch] == NoGap) return 1'b0;
    first = gap_base[ch] + gap_from[ch];
    return k >= first && k < first + gap_len[ch];
  endfunction

  // the state half of the loop RAM is addressed by channel
  localparam int StateBits = $bits(cph_loop_pkg::loop_state_t);

  function automatic cph_loop_pkg::loop_state_t loop_state(int ch);
    return cph_loop_pkg::loop_state_t'(dut.u_state_ram.mem_q[ch][StateBits-1:0]);
  endfunction

  function automatic int hist_sum(cph_loop_pkg::loop_state_t state);
    int sum;
    sum = 0;
    for (int n = 0; n < SecPeriod; n++) sum += int'(state.hist[n]);
    return sum;
  endfunction

  always @(posedge clk) begin
    if (load_noise) begin
      string path;
      if (!$value$plusargs("noise_file=%s", path)) begin
        $fatal(1, "no +noise_file");
      end
      $readmemh(path, noise);
    end
  end

  function automatic real sinc(real x);
    if (x < 1.0e-9 && x > -1.0e-9) begin
      return 1.0;
    end
    return $sin(3.141592653589793 * x) / (3.141592653589793 * x);
  endfunction

  function automatic real triangle(real x);
    real a;
    a = (x < 0.0) ? -x : x;
    return (a >= 1.0) ? 0.0 : 1.0 - a;
  endfunction

  function automatic logic signed [31:0] to_sum(real x);
    if (x > 2.0e9) return 32'sh7FFF_FFFF;
    if (x < -2.0e9) return -32'sh7FFF_FFFF;
    return 32'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
  endfunction

  function automatic real chip_rate();
    return (sig_mode == 2) ? 10.23e6 : 1.023e6;
  endfunction

  function automatic real carrier();
    return (sig_mode == 2) ? 1176.45e6 : 1575.42e6;
  endfunction

  function automatic real fcw_hz(logic [31:0] word);
    return real'($signed(word)) * SampleRate / Fcw;
  endfunction

  function automatic logic [31:0] hz_fcw(real hz);
    return 32'($rtoi(hz * Fcw / SampleRate + (hz < 0.0 ? -0.5 : 0.5)));
  endfunction

  // every run seeds its own bit generator, so that no test depends on the tests run before it
  function automatic int random_bit();
    random_state = random_state * 32'd1664525 + 32'd1013904223;
    return int'(random_state[31]);
  endfunction

  function automatic int coh_epochs(coh_e coh);
    case (coh)
      Coh2: return 2;
      Coh4: return 4;
      Coh5: return 5;
      Coh10: return 10;
      Coh20: return 20;
      default: return 1;
    endcase
  endfunction

  // channels in cn0_groups groups, each cn0_step_centi hundredths of a dB below the one before
  function automatic real channel_amplitude(int ch);
    real amp;
    amp = real'(amplitude_milli) / 1000.0;
    if (cn0_groups > 1) begin
      amp = amp * 10.0 ** (-real'((ch % cn0_groups) * cn0_step_centi) / 2000.0);
    end
    return amp;
  endfunction

  // one epoch of one channel from the truth and the NCOs in effect, added to the open interval
  task automatic correlate(int ch, int k);
    real df, amp, mean_phase, tau, half, re, im, sign, rc, rate, data_sign;
    real shape[3];
    int base, words;
    df = freq_true[ch] - fcw_hz(carr_fcw[ch]);
    amp = channel_amplitude(ch) * sinc(df * Period);
    mean_phase = phase_err[ch] + df * Period / 2.0 + rate_true * Period * Period / 6.0;
    rc = real'(code_fcw[ch]) * SampleRate / Fcw;
    rate = chip_rate() * (1.0 + freq_true[ch] / carrier());
    tau = code_err[ch] + (rate - rc) * Period / 2.0;
    half = 0.5;
    shape[0] = triangle(half - tau);
    shape[1] = triangle(tau);
    shape[2] = triangle(half + tau);
    sign = 1.0;
    if (data_on != 0 && bit_value[ch] != 0) sign = -sign;
    if (nh_on != 0 && (Nh20[j_of[ch]] ^ Nh20[t_of[ch]])) sign = -sign;
    re = amp * sign * $cos(TwoPi * mean_phase);
    im = amp * sign * $sin(TwoPi * mean_phase);
    words = (sig_mode == 2 && l5_data_on != 0) ? 2 * SumsPerDump : SumsPerDump;
    base = (((k - 1) * channels + ch) * words) % NoiseDepth;
    for (int n = 0; n < 3; n++) begin
      if (sig_mode == 2) begin
        // pilot on the quadrature axis
        sum_pilot[ch][2*n] += -im * shape[n] + real'(noise[(base+2*n)%NoiseDepth]);
        sum_pilot[ch][2*n+1] += re * shape[n] + real'(noise[(base+2*n+1)%NoiseDepth]);
      end else begin
        sum_data[ch][2*n] += re * shape[n] + real'(noise[(base+2*n)%NoiseDepth]);
        sum_data[ch][2*n+1] += im * shape[n] + real'(noise[(base+2*n+1)%NoiseDepth]);
      end
    end

    // L5 data component, NH10 and symbols on I5
    if (sig_mode == 2 && l5_data_on != 0) begin
      data_sign = (symbol_value[ch] != 0) ? -1.0 : 1.0;
      if (NhData[j_of[ch]] ^ Nh10[t_of[ch]%10]) data_sign = -data_sign;
      re = amp * data_sign * $cos(TwoPi * mean_phase);
      im = amp * data_sign * $sin(TwoPi * mean_phase);
      for (int n = 0; n < 3; n++) begin
        sum_data[ch][2*n] += re * shape[n] + real'(noise[(base+SumsPerDump+2*n)%NoiseDepth]);
        sum_data[ch][2*n+1] += im * shape[n] + real'(noise[(base+SumsPerDump+2*n+1)%NoiseDepth]);
      end
    end

    last_phase[ch] = mean_phase;
    last_tau[ch] = tau;
    phase_err[ch] = phase_err[ch] + df * Period + rate_true * Period * Period / 2.0;
    freq_true[ch] = freq_true[ch] + rate_true * Period;
    code_err[ch] = code_err[ch] + (rate - rc) * Period;
  endtask

  // hooks fire relative to the take of hook_ch in epoch hook_epoch
  always @(posedge clk) begin
    if (take && int'(take_sel) == hook_ch && epoch_now == hook_epoch && hook_kind != 0) begin
      hook_seen <= 1;
      hook_state_before <= dut.u_state_ram.mem_q[hook_ch];
      fork
        run_hook();
      join_none
    end
  end

  task automatic run_hook();
    repeat (hook_delay) @(posedge clk);
    @(negedge clk);
    if (hook_kind == 1) begin
      gen[hook_ch] = gen[hook_ch] + 1'b1;
    end else begin
      hook_cfg_valid = 1'b1;
      hook_cfg_chan = chan_t'(hook_ch);
      hook_cfg = cfg_saved[hook_ch];
      hook_cfg.ctrl[0] = 1'b0;
      @(negedge clk);
      hook_cfg_valid = 1'b0;
      if (hook_kind == 3) begin
        steer_pending(hook_ch);
        @(negedge clk);
        hook_cfg_valid = 1'b1;
        hook_cfg = cfg_saved[hook_ch];
        @(negedge clk);
        hook_cfg_valid = 1'b0;
      end
    end
  endtask

  // a STEER of the host, which the channel applies at its next dump epoch
  function automatic void steer_pending(int ch);
    gen[ch] = gen[ch] + 1'b1;
    pend_valid[ch] = 1'b1;
    pend_loop[ch] = 1'b0;
    pend[ch].carr_fcw = carr_fcw[ch] + 32'(hook_steer_delta);
    pend[ch].code_fcw = code_fcw[ch];
    pend[ch].sec_valid = 1'b0;
    pend[ch].coh_valid = hook_steer_coh >= 0;
    if (hook_steer_coh >= 0) pend[ch].coh = coh_e'(hook_steer_coh);
  endfunction

  always @(posedge clk) begin
    if (py_steer_valid) steer_pending(int'(py_steer_chan));
  end

  int quiet;
  int busy_cycles;

  always @(posedge clk) begin
    if (dut.u_intake.count_q == '0 && dut.state_q == '0 && !hook_cfg_valid && dump_valid == '0) begin
      quiet <= quiet + 1;
    end else begin
      quiet <= 0;
    end
    busy_cycles <= (dump_valid != '0) ? 0 : busy_cycles + 1;
  end

  // the quiet time also lets the status sweep pass every channel after the last commit
  task automatic wait_idle();
    @(posedge clk iff (quiet >= 4 + NumChannels || busy_cycles >= idle_limit));
  endtask

  task automatic run();
    logic [31:0] used_carr, used_code;
    logic applied, from_loop;
    logic skip_drawn;
    int expected;
    int length;
    int index;
    int applied_coh;
    int applied_sec;
    coh_e coh_dumped;
    cph_loop_pkg::loop_state_t state;
    cplx_t tracked;
    string path;

    burst_max = 0;
    posts = 0;
    missing_posts = 0;
    extra_posts = 0;
    bad_takes = 0;
    bad_coh = 0;
    seed_ok = 0;
    seed_bad = 0;
    hook_seen = 0;
    hook_posted = 0;
    hook_state_same = 0;
    hook_seed_ok = 0;
    port_waits = 0;
    stalled_epoch = 0;
    skipped = 0;
    held_lost = 0;
    takes_logged = 0;
    posts_logged = 0;
    dumped = '0;
    skip_now = '0;
    seeding = '0;
    rate_true = real'(dopp_rate_mhz) / 1000.0;
    random_state = data_seed;
    hold_state = data_seed ^ 32'h5BD1E995;
    chance_state = data_seed ^ 32'h2545F491;
    if (record_on != 0) begin
      if (!$value$plusargs("result_file=%s", path)) $fatal(1, "no +result_file");
      result_fd = $fopen(path, "w");
    end

    for (int ch = 0; ch < channels; ch++) begin
      real dopp;
      dopp = real'(dopp_start_mhz) / 1000.0 + 170.0 * real'(ch);
      freq_true[ch] = dopp + real'(dopp_offset_mhz) / 1000.0 + real'(dopp_fine_nhz) * 1.0e-9;
      phase_err[ch] = real'(phase_offset_milli) / 1000.0;
      code_err[ch] = real'(code_offset_milli) / 1000.0;
      carr_fcw[ch] = hz_fcw(dopp);
      code_fcw[ch] = 32'($rtoi(chip_rate() * (1.0 + dopp / carrier()) * Fcw / SampleRate + 0.5));
      held_count[ch] = 0;
      last_due[ch] = 0;
      replaced_of[ch] = 0;
      lost_at[ch] = 0;
      lost_count[ch] = 0;
      lost_waiting[ch] = 1'b0;
      lose_done[ch] = 1'b0;
      gap_base[ch] = (gap_kind[ch] == 1) ? 0 : NoGap;
      j_of[ch] = 0;
      t_of[ch] = (nh_on != 0) ? (ch + nh_base) % SecPeriod : 0;
      open_epochs[ch] = 0;
      coh_now[ch] = Coh1;
      coh_posted[ch] = Coh1;
      for (int n = 0; n < SumsPerDump; n++) begin
        sum_pilot[ch][n] = 0.0;
        sum_data[ch][n] = 0.0;
      end
      bit_value[ch] = random_bit();
      if (sig_mode == 2 && l5_data_on != 0) symbol_value[ch] = random_bit();
      if (steer_on != 0) begin
        pend_valid[ch] = 1'b1;
        pend_loop[ch] = 1'b0;
        pend[ch].carr_fcw = carr_fcw[ch] + 32'(steer_carr_delta);
        pend[ch].code_fcw = code_fcw[ch] + 32'(steer_code_delta);
        pend[ch].sec_valid = steer_sec[ch] >= 0;
        pend[ch].sec_phase = sec_t'(steer_sec[ch] >= 0 ? steer_sec[ch] : 0);
        pend[ch].coh_valid = steer_coh != 0;
        pend[ch].coh = coh_e'(steer_coh);
        freq_true[ch] = fcw_hz(pend[ch].carr_fcw) + real'(dopp_offset_mhz) / 1000.0;
      end else begin
        pend_valid[ch] = 1'b0;
      end
    end

    for (int k = 1; k <= epochs; k++) begin
      @(negedge clk);
      epoch_now = k;
      posted_now = '0;
      release_held(k);
      for (int ch = 0; ch < channels; ch++) begin
        // a carrier phase step at the start of the gap window
        if (gap_step_milli[ch] != 0 && gap_base[ch] != NoGap &&
            k == gap_base[ch] + gap_from[ch]) begin
          phase_err[ch] = phase_err[ch] + real'(gap_step_milli[ch]) / 1000.0;
        end
        correlate(ch, k);
        open_epochs[ch]++;
        used_carr = carr_fcw[ch];
        used_code = code_fcw[ch];
        j_of[ch] = (j_of[ch] + 1) % SecPeriod;
        t_of[ch] = (nh_on != 0) ? (t_of[ch] + 1) % SecPeriod : 0;
        if (data_on != 0 && (k + SecPeriod - (ch + bit_base) % SecPeriod) % SecPeriod == 0) begin
          bit_value[ch] = random_bit();
        end
        if (sig_mode == 2 && l5_data_on != 0 && t_of[ch] % 10 == 0) begin
          symbol_value[ch] = random_bit();
        end

        // dump epoch of the length in effect, then the pending update
        length = coh_epochs(coh_now[ch]);
        index = j_of[ch];
        dumped[ch] = (j_of[ch] % length == 0);
        seeding[ch] = dumped[ch] && dut.seed_q[ch];

        // A skipped dump raises no event and is overwritten by the next one before the loop takes
        // it, as in a mailbox whose channel still waits for the loops.
        skip_drawn = skip_permille[ch] > 0 && loop_mode[ch] && dumped[ch] &&
            chance(skip_permille[ch]);
        skip_now[ch] = loop_mode[ch] && dumped[ch] && !dut.seed_q[ch] &&
            ((skip_period > 0 && (k + 3 * ch) % skip_period == 0 && (skip_long == 0 || length > 1)) ||
             in_gap(ch, k) || skip_drawn);
        if (skip_now[ch]) skipped++;
        applied_coh = -1;
        applied_sec = -1;
        coh_dumped = coh_now[ch];
        if (dumped[ch]) begin
          applied = 1'b0;
          from_loop = 1'b0;
          if (pend_valid[ch]) begin
            applied = 1'b1;
            from_loop = pend_loop[ch];
            carr_fcw[ch] = pend[ch].carr_fcw;
            code_fcw[ch] = pend[ch].code_fcw;
            // a loop post carries the index less the epoch count, a STEER the index itself
            if (pend[ch].sec_valid) begin
              j_of[ch] = pend_loop[ch] ? (k + int'(pend[ch].sec_phase)) % SecPeriod :
                  int'(pend[ch].sec_phase);
              applied_sec = j_of[ch];
            end
            if (pend[ch].coh_valid) begin
              if (pend_loop[ch] && pend[ch].coh != Coh1 &&
                  pend[ch].coh != coh_e'(cfg_saved[ch].ctrl[7:5])) begin
                bad_coh++;
              end
              coh_now[ch] = pend[ch].coh;
              coh_posted[ch] = pend[ch].coh;
              applied_coh = int'(pend[ch].coh);
            end
            pend_valid[ch] = 1'b0;
          end
          mbox[ch] = '0;
          for (int n = 0; n < 3; n++) begin
            mbox[ch].sums[SumDataEarly+n].i = to_sum(sum_data[ch][2*n]);
            mbox[ch].sums[SumDataEarly+n].q = to_sum(sum_data[ch][2*n+1]);
            mbox[ch].sums[SumPilotEarly+n].i = to_sum(sum_pilot[ch][2*n]);
            mbox[ch].sums[SumPilotEarly+n].q = to_sum(sum_pilot[ch][2*n+1]);
          end
          for (int n = 0; n < SumsPerDump; n++) begin
            sum_pilot[ch][n] = 0.0;
            sum_data[ch][n] = 0.0;
          end
          mbox[ch].hdr.epoch = 32'(k);
          mbox[ch].hdr.rx_time = 64'(k) * 64'd40000;
          mbox[ch].hdr.carr_fcw_used = used_carr;
          mbox[ch].hdr.code_fcw_used = used_code;
          mbox[ch].hdr.carr_fcw_next = carr_fcw[ch];
          mbox[ch].hdr.code_fcw_next = code_fcw[ch];
          mbox[ch].hdr.gen = gen[ch];
          mbox[ch].hdr.flags.applied = applied;
          mbox[ch].hdr.flags.loop = from_loop;
          mbox[ch].hdr.align.epoch_mod = sec_t'(k % SecPeriod);
          mbox[ch].hdr.align.sec_index = sec_t'(index);
          mbox[ch].hdr.align.coh = coh_dumped;
          mbox[ch].hdr.align.epochs = 5'(open_epochs[ch]);
          open_epochs[ch] = 0;
        end
        // the loop state is that of the dumps up to the previous epoch
        if (record_on != 0) begin
          tracked = (sig_mode == 2) ? mbox[ch].sums[SumPilotPrompt] : mbox[ch].sums[SumDataPrompt];
          state = loop_state(ch);
          $fwrite(result_fd, "%0d %0d %.9e %.9e %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", k,
                  ch, last_phase[ch], last_tau[ch], status[ch], dumped[ch], length, index,
                  t_of[ch], applied_coh, applied_sec, $signed(used_carr), used_code,
                  tracked.i, tracked.q);
          $fdisplay(result_fd, " %0d %0d %0d %0d %0d %0d", skip_now[ch], state.amp, state.bin,
                    $signed(state.freq), hist_sum(state), state.power);
        end
      end

      // dumps of one sample, slot by slot
      expected = 0;
      burst_start = cycle;
      for (int s = 0; s < NumSlots; s++) begin
        for (int e = 0; e < NumEngines; e++) begin
          int ch;
          ch = e * NumSlots + s;
          dump_valid[e] = loop_mode[ch] && dumped[ch] && !skip_now[ch];
          dump_slot[e] = slot_t'(s);
          if (loop_mode[ch] && dumped[ch] && !skip_now[ch]) begin
            mbox_flag[ch] = 1'b1;
            expected++;
          end
        end
        @(negedge clk);
      end
      dump_valid = '0;
      wait_idle();

      // a loop still busy at the limit ends the run, and the test fails on stalled_epoch
      if (cycle - burst_start >= idle_limit) begin
        stalled_epoch = k;
        break;
      end
      burst_last = last_post_cycle - burst_start;
      if (expected > 0 && burst_last > burst_max) burst_max = burst_last;

      for (int ch = 0; ch < channels; ch++) begin
        if (mbox_flag[ch]) missing_posts++;
        if (loop_mode[ch] && dumped[ch] && !skip_now[ch] && !posted_now[ch] &&
            !(k == hook_epoch && ch == hook_ch)) begin
          missing_posts++;
        end
        if (seeding[ch] && posted_now[ch]) begin
          if (last_post[ch].carr_fcw == mbox[ch].hdr.carr_fcw_next &&
              last_post[ch].code_fcw == mbox[ch].hdr.code_fcw_next) seed_ok++;
          else seed_bad++;
        end
      end
      if (k == hook_epoch && hook_kind != 0) begin
        hook_posted = posted_now[hook_ch];
        hook_state_same = (dut.u_state_ram.mem_q[hook_ch] == hook_state_before);
      end
      if (k == hook_epoch + 1 && hook_kind == 3) begin
        hook_seed_ok = posted_now[hook_ch] && seeding[hook_ch] &&
            mbox[hook_ch].hdr.carr_fcw_used + 32'(hook_steer_delta) ==
            mbox[hook_ch].hdr.carr_fcw_next &&
            last_post[hook_ch].carr_fcw == mbox[hook_ch].hdr.carr_fcw_next;
      end
    end

    sec_aligned = 0;
    for (int ch = 0; ch < channels; ch++) begin
      if (j_of[ch] == t_of[ch]) sec_aligned++;
    end
    if (record_on != 0) $fclose(result_fd);
  endtask

  initial begin
    forever begin
      @(posedge clk iff start);
      done = 1'b0;
      run();
      done = 1'b1;
    end
  end

endmodule
