`timescale 1ns / 1ps

module tb_loop;

  import cph_pkg::*;

  localparam int NumEngines = 4;
  localparam int NumChannels = NumEngines * NumSlots;
  localparam int NoiseDepth = 1 << 19;
  localparam int SumsPerDump = 6;
  localparam real SampleRate = 40.0e6;
  localparam real EpochSamples = 40000.0;
  localparam real Period = 1.0e-3;
  localparam real TwoPi = 6.283185307179586;
  localparam real Fcw = 4294967296.0;
  localparam int IdleTimeout = 40000;
  localparam logic [SecPeriod-1:0] Nh20 = 20'h72B20;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // settings written by the cocotb test
  logic rst_n;
  logic start;
  logic done;
  logic load_noise;
  int epochs;
  int sig_mode;
  int amplitude_milli;
  int dopp_offset_mhz;
  int dopp_rate_mhz;
  int code_offset_milli;
  int phase_offset_milli;
  int data_on;
  int nh_on;
  int nh_base;
  int bit_base;
  int steer_on;
  int steer_carr_delta;
  int steer_code_delta;
  int hook_kind;
  int hook_ch;
  int hook_epoch;
  int hook_delay;
  int hook_steer_delta;
  int record_on;
  logic py_cfg_valid;
  chan_t py_cfg_chan;
  loop_cfg_t py_cfg;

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
  int j_of[NumChannels];
  int t_of[NumChannels];

  // DUT
  logic [NumEngines-1:0] dump_valid;
  slot_t [NumEngines-1:0] dump_slot;
  chan_t take_sel;
  logic take;
  mbox_entry_t entry;
  gen_t [NumChannels-1:0] gen;
  logic cfg_valid;
  chan_t cfg_chan;
  loop_cfg_t cfg;
  loop_post_t post;
  loop_status_t [NumChannels-1:0] status;

  cph_loop #(
    .NumEngines(NumEngines)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .dump_valid_i(dump_valid),
    .dump_slot_i(dump_slot),
    .take_sel_o(take_sel),
    .take_o(take),
    .entry_i(entry),
    .gen_i(gen),
    .cfg_valid_i(cfg_valid),
    .cfg_chan_i(cfg_chan),
    .cfg_i(cfg),
    .post_o(post),
    .status_o(status)
  );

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
  logic [NumChannels-1:0] seeding;
  real phase_err[NumChannels];
  real code_err[NumChannels];
  real freq_true[NumChannels];
  real rate_true;
  int epoch_now;
  int cycle;
  int last_post_cycle;
  int burst_start;
  int bit_value[NumChannels];
  int result_fd;
  logic [$bits(cph_loop_pkg::loop_state_t)-1:0] hook_state_before;

  // hook actions on the port
  logic hook_cfg_valid;
  chan_t hook_cfg_chan;
  loop_cfg_t hook_cfg;

  assign cfg_valid = py_cfg_valid || hook_cfg_valid;
  assign cfg_chan = hook_cfg_valid ? hook_cfg_chan : py_cfg_chan;
  assign cfg = hook_cfg_valid ? hook_cfg : py_cfg;
  // the entry is scrambled outside the take cycle, so a copy taken at any other time shows
  always @(take_sel or take) entry = take ? mbox[take_sel] : ~mbox[take_sel];

  initial begin
    done = 1'b0;
    dump_valid = '0;
    dump_slot = '0;
    hook_cfg_valid = 1'b0;
    hook_cfg_chan = '0;
    hook_cfg = '0;
    gen = '0;
    loop_mode = '0;
    mbox_flag = '0;
    cycle = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // LOOPS commands bump the generation, as the correlator does
  always @(posedge clk) begin
    if (cfg_valid) begin
      gen[cfg_chan] <= gen[cfg_chan] + 1'b1;
      loop_mode[cfg_chan] <= cfg.ctrl[0];
      if (cfg.ctrl[0]) begin
        cfg_saved[cfg_chan] <= cfg;
      end
    end
  end

  // takes and posts
  always @(posedge clk) begin
    if (take) begin
      if (!mbox_flag[take_sel]) begin
        bad_takes <= bad_takes + 1;
      end
      mbox_flag[take_sel] <= 1'b0;
    end
    if (post.valid) begin
      last_post_cycle <= cycle;
      posts <= posts + 1;
      if (posted_now[post.chan]) begin
        extra_posts <= extra_posts + 1;
      end
      posted_now[post.chan] <= 1'b1;
      if (post.gen == gen[post.chan] && loop_mode[post.chan] &&
          !(pend_valid[post.chan] && !pend_loop[post.chan])) begin
        pend_valid[post.chan] <= 1'b1;
        pend_loop[post.chan] <= 1'b1;
        pend[post.chan].carr_fcw <= post.carr_fcw;
        pend[post.chan].code_fcw <= post.code_fcw;
        pend[post.chan].coh_valid <= post.coh_valid;
        pend[post.chan].coh <= post.coh;
        pend[post.chan].sec_valid <= post.sec_valid;
        pend[post.chan].sec_phase <= post.sec_phase;
      end
    end
  end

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

  // one interval of one channel: sums from the truth and the NCOs in effect
  task automatic correlate(int ch, int k, ref cplx_t early, ref cplx_t prompt, ref cplx_t late);
    real df, amp, mean_phase, tau, half, re, im, sign, rc, rate;
    int base;
    df = freq_true[ch] - fcw_hz(carr_fcw[ch]);
    amp = real'(amplitude_milli) / 1000.0 * sinc(df * Period);
    mean_phase = phase_err[ch] + df * Period / 2.0 + rate_true * Period * Period / 6.0;
    rc = real'(code_fcw[ch]) * SampleRate / Fcw;
    rate = chip_rate() * (1.0 + freq_true[ch] / carrier());
    tau = code_err[ch] + (rate - rc) * Period / 2.0;
    half = 0.5;
    sign = 1.0;
    if (data_on != 0 && bit_value[ch] != 0) sign = -sign;
    if (nh_on != 0 && (Nh20[j_of[ch]] ^ Nh20[t_of[ch]])) sign = -sign;
    re = amp * sign * $cos(TwoPi * mean_phase);
    im = amp * sign * $sin(TwoPi * mean_phase);
    base = (((k - 1) * NumChannels + ch) * SumsPerDump) % NoiseDepth;
    if (sig_mode == 2) begin
      // pilot on the quadrature axis
      early.i = to_sum(-im * triangle(half - tau) + real'(noise[base+0]));
      early.q = to_sum(re * triangle(half - tau) + real'(noise[base+1]));
      prompt.i = to_sum(-im * triangle(tau) + real'(noise[base+2]));
      prompt.q = to_sum(re * triangle(tau) + real'(noise[base+3]));
      late.i = to_sum(-im * triangle(half + tau) + real'(noise[base+4]));
      late.q = to_sum(re * triangle(half + tau) + real'(noise[base+5]));
    end else begin
      early.i = to_sum(re * triangle(half - tau) + real'(noise[base+0]));
      early.q = to_sum(im * triangle(half - tau) + real'(noise[base+1]));
      prompt.i = to_sum(re * triangle(tau) + real'(noise[base+2]));
      prompt.q = to_sum(im * triangle(tau) + real'(noise[base+3]));
      late.i = to_sum(re * triangle(half + tau) + real'(noise[base+4]));
      late.q = to_sum(im * triangle(half + tau) + real'(noise[base+5]));
    end
    if (record_on != 0) begin
      $fdisplay(result_fd, "%0d %0d %.9e %.9e %0d", k, ch, mean_phase, tau, status[ch]);
    end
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
        gen[hook_ch] = gen[hook_ch] + 1'b1;
        pend_valid[hook_ch] = 1'b1;
        pend_loop[hook_ch] = 1'b0;
        pend[hook_ch].carr_fcw = carr_fcw[hook_ch] + 32'(hook_steer_delta);
        pend[hook_ch].code_fcw = code_fcw[hook_ch];
        pend[hook_ch].sec_valid = 1'b0;
        pend[hook_ch].coh_valid = 1'b0;
        @(negedge clk);
        hook_cfg_valid = 1'b1;
        hook_cfg = cfg_saved[hook_ch];
        @(negedge clk);
        hook_cfg_valid = 1'b0;
      end
    end
  endtask

  int quiet;
  int busy_cycles;

  always @(posedge clk) begin
    if (dut.fifo_empty && dut.state_q == '0 && !hook_cfg_valid && dump_valid == '0) begin
      quiet <= quiet + 1;
    end else begin
      quiet <= 0;
    end
    busy_cycles <= (dump_valid != '0) ? 0 : busy_cycles + 1;
  end

  task automatic wait_idle();
    @(posedge clk iff (quiet >= 4 || busy_cycles >= IdleTimeout));
  endtask

  task automatic run();
    cplx_t early, prompt, late;
    logic [31:0] used_carr, used_code;
    logic applied, from_loop;
    int expected;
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
    rate_true = real'(dopp_rate_mhz) / 1000.0;
    if (record_on != 0) begin
      if (!$value$plusargs("result_file=%s", path)) $fatal(1, "no +result_file");
      result_fd = $fopen(path, "w");
    end

    for (int ch = 0; ch < NumChannels; ch++) begin
      real dopp;
      dopp = -3000.0 + 170.0 * real'(ch);
      freq_true[ch] = dopp + real'(dopp_offset_mhz) / 1000.0;
      phase_err[ch] = real'(phase_offset_milli) / 1000.0;
      code_err[ch] = real'(code_offset_milli) / 1000.0;
      carr_fcw[ch] = hz_fcw(dopp);
      code_fcw[ch] = 32'($rtoi(chip_rate() * (1.0 + dopp / carrier()) * Fcw / SampleRate + 0.5));
      j_of[ch] = 0;
      t_of[ch] = (nh_on != 0) ? (ch + nh_base) % SecPeriod : 0;
      bit_value[ch] = $urandom_range(1);
      if (steer_on != 0) begin
        pend_valid[ch] = 1'b1;
        pend_loop[ch] = 1'b0;
        pend[ch].carr_fcw = carr_fcw[ch] + 32'(steer_carr_delta);
        pend[ch].code_fcw = code_fcw[ch] + 32'(steer_code_delta);
        pend[ch].sec_valid = 1'b0;
        pend[ch].coh_valid = 1'b0;
        freq_true[ch] = fcw_hz(pend[ch].carr_fcw) + real'(dopp_offset_mhz) / 1000.0;
      end else begin
        pend_valid[ch] = 1'b0;
      end
    end

    for (int k = 1; k <= epochs; k++) begin
      @(negedge clk);
      epoch_now = k;
      posted_now = '0;
      for (int ch = 0; ch < NumChannels; ch++) begin
        correlate(ch, k, early, prompt, late);
        j_of[ch] = (j_of[ch] + 1) % SecPeriod;
        t_of[ch] = (nh_on != 0) ? (t_of[ch] + 1) % SecPeriod : 0;
        if (data_on != 0 && (k + SecPeriod - (ch + bit_base) % SecPeriod) % SecPeriod == 0) begin
          bit_value[ch] = $urandom_range(1);
        end
        used_carr = carr_fcw[ch];
        used_code = code_fcw[ch];
        applied = 1'b0;
        from_loop = 1'b0;
        if (pend_valid[ch]) begin
          applied = 1'b1;
          from_loop = pend_loop[ch];
          carr_fcw[ch] = pend[ch].carr_fcw;
          code_fcw[ch] = pend[ch].code_fcw;
          if (pend[ch].sec_valid) j_of[ch] = int'(pend[ch].sec_phase);
          if (pend[ch].coh_valid && pend[ch].coh != Coh1) bad_coh++;
          pend_valid[ch] = 1'b0;
        end
        mbox[ch] = '0;
        mbox[ch].sums[SumDataEarly] = (sig_mode == 2) ? '0 : early;
        mbox[ch].sums[SumDataPrompt] = (sig_mode == 2) ? '0 : prompt;
        mbox[ch].sums[SumDataLate] = (sig_mode == 2) ? '0 : late;
        mbox[ch].sums[SumPilotEarly] = (sig_mode == 2) ? early : '0;
        mbox[ch].sums[SumPilotPrompt] = (sig_mode == 2) ? prompt : '0;
        mbox[ch].sums[SumPilotLate] = (sig_mode == 2) ? late : '0;
        mbox[ch].hdr.epoch = 32'(k);
        mbox[ch].hdr.rx_time = 64'(k) * 64'd40000;
        mbox[ch].hdr.carr_fcw_used = used_carr;
        mbox[ch].hdr.code_fcw_used = used_code;
        mbox[ch].hdr.carr_fcw_next = carr_fcw[ch];
        mbox[ch].hdr.code_fcw_next = code_fcw[ch];
        mbox[ch].hdr.gen = gen[ch];
        mbox[ch].hdr.flags.applied = applied;
        mbox[ch].hdr.flags.loop = from_loop;
        seeding[ch] = dut.seed_q[ch];
      end
      entry = take ? mbox[take_sel] : ~mbox[take_sel];

      // all channels dump in one sample, slot by slot
      expected = 0;
      burst_start = cycle;
      for (int s = 0; s < NumSlots; s++) begin
        for (int e = 0; e < NumEngines; e++) begin
          int ch;
          ch = e * NumSlots + s;
          dump_valid[e] = loop_mode[ch];
          dump_slot[e] = slot_t'(s);
          if (loop_mode[ch]) begin
            mbox_flag[ch] = 1'b1;
            expected++;
          end
        end
        @(negedge clk);
      end
      dump_valid = '0;
      wait_idle();
      burst_last = last_post_cycle - burst_start;
      if (expected > 0 && burst_last > burst_max) burst_max = burst_last;

      for (int ch = 0; ch < NumChannels; ch++) begin
        if (mbox_flag[ch]) missing_posts++;
        if (loop_mode[ch] && !posted_now[ch] && !(k == hook_epoch && ch == hook_ch)) begin
          missing_posts++;
        end
        if (seeding[ch] && posted_now[ch]) begin
          if (pend[ch].carr_fcw == mbox[ch].hdr.carr_fcw_next &&
              pend[ch].code_fcw == mbox[ch].hdr.code_fcw_next) seed_ok++;
          else seed_bad++;
        end
      end
      if (k == hook_epoch && hook_kind != 0) begin
        hook_posted = posted_now[hook_ch];
        hook_state_same = (dut.u_state_ram.mem_q[hook_ch] == hook_state_before);
      end
      if (k == hook_epoch + 1 && hook_kind == 3) begin
        hook_seed_ok = posted_now[hook_ch] && seeding[hook_ch] &&
            mbox[hook_ch].hdr.carr_fcw_used + 32'(hook_steer_delta) == mbox[hook_ch].hdr.carr_fcw_next &&
            pend[hook_ch].carr_fcw == mbox[hook_ch].hdr.carr_fcw_next;
      end
    end

    sec_aligned = 0;
    for (int ch = 0; ch < NumChannels; ch++) begin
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
