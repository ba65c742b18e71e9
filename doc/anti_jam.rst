Anti-jam front end
==================

``cph_aj_top`` sits between three ADCs and the sample ports of ``cph_top``. It takes 12-bit complex
samples, removes their DC offset, blanks pulses, removes narrowband interferers with adaptive notch
filters and requantizes each band to the 4-bit I and 4-bit Q that the engine accepts. It runs on the
engine's 360 MHz clock with one reset, so it has the same nine-cycle sample frame. Its outputs connect
to ``cph_top`` with no glue.

The block has one fixed latency of exactly ``LATENCY`` = 15 samples in every mode, for every
configuration and across every commit. A stage that is off passes its input through a delay of the
same length as its processing path.

Every figure in this document is normative. The bit-exact reference model is written from it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``clk_i``
     - in
     - core clock, 360 MHz
   * - ``rst_ni``
     - in
     - reset, active low, asserted asynchronously and released through the reset synchronizer
   * - ``adc_strobe_i``
     - in
     - one cycle high per ADC sample, synchronous to ``clk_i``
   * - ``adc_l1_i[23:0]``, ``adc_l2_i[23:0]``, ``adc_l5_i[23:0]``
     - in
     - I in bits 23:12, Q in bits 11:0, two's complement, valid in the cycle of ``adc_strobe_i``
   * - ``sample_strobe_o``
     - out
     - one cycle high per output sample
   * - ``sample_l1_o[7:0]``, ``sample_l2_o[7:0]``, ``sample_l5_o[7:0]``
     - out
     - I in bits 7:4, Q in bits 3:0, two's complement, valid in the cycle of ``sample_strobe_o`` and
       held until the next one
   * - ``paddr_i[11:0]``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i[31:0]``,
       ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - APB4 slave requests
   * - ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
     - out
     - APB4 slave responses
   * - ``irq_o``
     - out
     - level interrupt, active high

Reset
-----

While ``rst_ni`` is asserted the block drives ``sample_strobe_o``, ``pready_o``, ``pslverr_o`` and
``irq_o`` low, ignores ``adc_strobe_i`` and holds every register at its reset value. Every sample
register of the chain resets to zero, so the first ``LATENCY`` output samples after reset are zero.
The reset synchronizer releases the internal reset on the second rising edge of ``clk_i`` after
``rst_ni`` rises. An APB access that starts in the first cycle after ``rst_ni`` rises is held with
``pready_o`` low until the internal reset ends and then completes normally. A strobe is accepted from
the first cycle after the internal reset ends. The block has one clock and one reset, so no part of it
can be reset alone.

Frames and latency
------------------

A strobe in cycle ``t`` is accepted when no strobe was accepted in cycles ``t - 8`` to ``t - 1``.
A strobe that comes sooner is dropped whole and sets the sticky ``OVERRUN`` status bit. It starts no
frame and produces no output strobe.

Accepted strobes are numbered from 0 after reset. Accepted strobe ``f`` starts frame ``f``. In frame
``f`` every stage of every band processes one sample, as listed below, and all its state advances by
one sample. Stages never depend on each other within a frame, so the order in which the hardware
works through a frame is free. A stage whose sample number is negative processes a zero sample that
is neither clipped, hit nor blanked, because every sample register resets to zero.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - sample processed in frame ``f``
   * - input (DC removal, input statistics)
     - ``cph_aj_in``
     - ``f``
   * - blanker entry (envelope, floor, threshold, run, pulse count)
     - ``cph_aj_blank``
     - ``f - 1``
   * - blanker decision (look-ahead and post extension)
     - ``cph_aj_blank``
     - ``f - 10``
   * - notch section ``k`` (``k`` = 0, 1, 2)
     - ``cph_aj_notch``
     - ``f - 11 - k``
   * - gain and requantization
     - ``cph_aj_quant``
     - ``f - 15``

The output strobe of frame ``f`` is driven in cycle ``a + 6``, where ``a`` is the cycle of accepted
strobe ``f``, and carries output sample ``f - 15`` (zero for ``f`` < 15). The output strobe stream is
therefore the accepted input stream delayed by six cycles, and any legal spacing comes out unchanged.
When strobes stop the last samples stay in the block until strobes resume.

The output index of frame ``f`` is ``f``. It is also the number of output strobes before the one of
frame ``f``, and it steps on the same strobes as the engine's receiver time, so the two differ by a
constant. ``OUT_INDEX`` reads the number of output strobes so far. Sample ``m`` leaves the block at
output index ``m + LATENCY``.

Each frame uses the configuration that is active in the cycle of its accepted strobe. Widths below
are in bits. ``rnd(x, s)`` is ``(x + 2^(s-1)) >>> s`` for ``s`` >= 1 (round half up), ``sat(x, N)``
clamps ``x`` to the ``N``-bit two's complement range, ``>>>`` is an arithmetic shift and ``|x|`` of
the most negative value is its magnitude (one bit wider).

DC removal
----------

Each band keeps a 28-bit signed DC estimate ``D`` per component with 16 fractional bits. For input
``x`` (12-bit, per component):

.. code-block:: text

   xd     = sat(x - rnd(D, 16), 12)
   D_next = D + (((x << 16) - D) >>> dc_shift)

With DC removal off, ``xd = x`` and ``D`` is held at zero. ``dc_shift`` is used clamped to 8 to 24.
With the blanker on, ``D`` also holds in every frame that follows a blanker entry frame with a hit or
with the post counter ``p_e`` (below) left above zero. The clipped body of a strong pulse carries a
DC term of its own that would otherwise move ``D`` by several LSB.
An input component is clipped when it equals -2048 or 2047. The input statistics count samples with
either component clipped and sum ``xd_i^2 + xd_q^2``.

Pulse blanker
-------------

The entry stage compares the envelope of ``xd``, or of its prediction error once section 0 of the band
is engaged. The prediction error removes the interferer that section 0 has taken, so a pulse on top
of a strong CW is measured against the noise and not against the CW. A predictor ``q`` (2 x 24 signed,
11 fractional bits, cleared by reset) runs the recursion of section 0 on the blanker's own input,
with ``z18`` of section 0 as the previous frame left it (zero in a frame whose configuration disables
section 0) and the frame's own ``m``:

.. code-block:: text

   x3   = xd << 3                                  (16-bit, 3 fractional bits)
   q16  = sat(rnd(q, 8), 16)
   p    = z18 * q16
   pred = sat(rnd(p, 16), 16)
   w    = sat(x3 - pred, 16)
   e    = en0 ? min(rnd(env(w), 3), 4095)
              : max(|xd_i|, |xd_q|) + (min(|xd_i|, |xd_q|) >> 1)      (12-bit unsigned)
   q    = trip ? sat(x3 << 8, 24)
        : hit  ? hold(p, z18)
        :        sat(rnd(p, 8) + (((x3 << 8) - rnd(p, 8)) >>> m), 24)

``en0`` is the ``en`` of section 0 as the previous frame left it, and 0 while section 0 is disabled.
``env`` is the 16-bit envelope of the notch sections and ``hold`` is the propagation of a blanked
sample given under the notch cascade. The predictor runs whenever the blanker is on, so it is ready
when section 0 engages. On a hit it advances by the zero's angle at unit gain, as a blanked sample
does in a section, so a pulse neither disturbs it nor lets it decay. A prediction that decays by
``|z0|`` on every hit would fall short of the interferer after a long pulse, and every later sample
would then be a hit. ``trip`` (below) re-seeds it from the input.

The noise floor ``F`` is 20-bit unsigned with 8 fractional bits and resets to full scale
(``0xFFF00``). A sample is over threshold when

.. code-block:: text

   adaptive mode:  (e << 12) > F * factor        (factor: 8-bit unsigned, 4 fractional bits)
   fixed mode:     e > fixed_threshold            (12-bit)

In adaptive mode ``over`` is set only when the sample before was over threshold too (a 1-bit flag,
cleared by reset), so ``factor`` can sit close to the noise without isolated noise peaks blanking.
A pulse edge is over threshold on consecutive samples, and its first sample over threshold is still
covered by ``pre``. In fixed mode ``over`` is the comparison of the sample alone.

The raw flag is ``raw = over | (clip_blank & clipped)``. Blanking comes in episodes, and each episode
is bounded. An episode starts with a raw sample and ends only after 32 consecutive quiet samples,
which have neither ``raw`` nor the post extension (``p_e`` > 0, as the previous sample left it). A
run counter ``r`` (16-bit) counts every sample of the episode, raw or not, and a quiet counter ``nq``
(6-bit) counts the quiet samples:

.. code-block:: text

   quiet  = !raw & (p_e == 0)
   nq'    = quiet ? min(nq + 1, 32) : 0
   r'     = ((r == 0) & !raw) | (nq' == 32) ? 0
          : (r == max_run)                  ? max_run
          : min(r + 1, raw ? max_run : max_run - 1)
   hit    = raw & (r' < max_run)
   trip   = raw & (r == max_run - 1)

So the hits of an episode lie in its first ``max_run`` - 1 samples, however single clean samples
interrupt them. ``r`` reaches ``max_run`` only on a raw sample, so an episode trips only when a raw
sample is refused its hit, and a long quiet tail (a large ``post``) never trips it. In the trip sample
the floor is re-seeded to ``F = e << 8``, the predictor ``q`` is re-seeded from the input and the
sticky ``CONTINUOUS`` status bit is set. No sample of the episode after the trip is a hit, and the
episode then ends 32 quiet samples after its last raw sample and post extension. For a steady interferer in adaptive mode the re-seeded floor and predictor end the raw
samples. In fixed mode and for clipping the episode lasts as long as the condition does, with no hit
after the trip. ``max_run`` is used clamped to 2 to 65535.

A hit at sample ``j`` blanks samples ``j - pre`` to ``j + post`` (below), so an episode that starts at
``a`` blanks only samples ``a - pre`` to ``a + max_run - 2 + post``, and the blanked samples of two
episodes are at least ``32 - pre`` unblanked samples apart. Blanking that a pulse starts therefore
ends within ``max_run + pre + post`` samples of the pulse's first raw sample, whatever follows. In any
window of ``max_run - 1 + pre + post`` + ``32 - pre`` samples a band blanks at most
``max_run - 1 + pre + post`` samples. The bound holds between commits that change ``pre``, ``post`` or
``max_run`` or turn the blanker on.

Pulses whose quiet gaps, after the post extension, stay under 32 samples form one episode, so a train
of them is blanked for ``max_run`` - 1 samples and then passes until 32 quiet samples come. This is
the price of a bound that no pattern of hits can defeat. Firmware that expects such trains raises
``max_run``.

The floor follows the envelope on samples that are neither hits nor inside the post extension of a
hit. An entry-side counter ``p_e`` (8-bit) gives the extension:

.. code-block:: text

   frozen  = hit | (p_e > 0)
   p_e     = hit ? post : max(p_e - 1, 0)
   F_next  = F + (((e << 8) - F) >>> floor_shift)      when adaptive, not frozen and not re-seeded

In fixed mode the floor holds. ``floor_shift`` is 0 to 15.

Pulses are counted at entry with a hold-off counter ``h`` (6-bit) on strong hits. A hit is strong
when it is clipped with ``clip_blank`` set, or when its envelope is over twice the threshold:

.. code-block:: text

   adaptive mode:  (e << 11) > F * factor
   fixed mode:     e > (fixed_threshold << 1)

A strong hit with ``h`` = 0 starts a pulse and is counted. ``h`` becomes 32 on a strong hit and
counts down to zero otherwise. Two runs of strong hits are one pulse unless at least 32 samples
without one lie between them. Counting on twice the threshold keeps the count off the slow edges of a
weak pulse, where noise splits the hits, and keeps the runs of two close strong pulses apart.

The entry stage writes ``xd`` and ``hit`` into a look-ahead line. The decision stage handles sample
``m`` = ``f - 10`` with the hits of ``m`` to ``m + pre``, all of them written in earlier frames, and a
post counter ``p_d`` (8-bit):

.. code-block:: text

   blank[m] = (p_d > 0) | hit[m] | hit[m+1] | ... | hit[m+pre]
   p_d      = hit[m] ? post : max(p_d - 1, 0)

So a hit at ``j`` blanks samples ``j - pre`` to ``j + post``. ``pre`` is used clamped to 0 to 8,
``post`` is 0 to 255. The decision stage counts blanked samples. The sample value passes unchanged
and the blank flag travels with it. The block output of a blanked sample is zero.

With the blanker off, ``hit`` and ``trip`` are 0 and ``F``, ``r``, ``nq``, ``p_e``, ``h``, ``q`` and the
over-threshold flag hold their values. Hits already in the look-ahead line and the post counter still drain through the
decision stage.

Notch cascade
-------------

The notch data word is 16-bit signed with 3 fractional bits. The input of section 0 is
``x0 = xd << 3`` of the decision stage, with its blank flag ``b``. Section ``k`` of band ``n`` is a
complex one-zero, one-pole filter

.. code-block:: text

   H(z) = (1 - z0 z^-1) / (1 - r z0 z^-1),     r = 1 - 2^-m

The section is built as a one-pole predictor ``t`` of its input and a prediction error ``v``:

.. code-block:: text

   t[n] = r z0 t[n-1] + (1 - r) u[n]
   v[n] = u[n] - z0 t[n-1]

which has exactly the response ``H(z)``. For a steady interferer ``t`` follows the interferer and
``z0 t[n-1]`` predicts the next input. The zero adapts on the gradient of ``|v|^2`` with ``t`` as the
regressor. A gradient taken with the raw input as the regressor ignores the pole and leaves the zero
inside the unit circle, which limits the notch depth to about 10 dB below the interferer.

Each section keeps this state, all cleared by reset:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``z``
     - 2 x 26 signed, 24 fractional bits
     - zero ``z0``
   * - ``t``
     - 2 x 24 signed, 11 fractional bits
     - predictor state ``t[n-1]``
   * - ``t2``
     - 2 x 16 signed, 3 fractional bits
     - ``t[n-2]`` as rounded for the last product
   * - ``v1``
     - 2 x 16 signed, 3 fractional bits
     - the last prediction error
   * - ``ain``, ``aout``
     - 28 unsigned, 15 fractional bits
     - smoothed envelopes of input and prediction error
   * - ``en``
     - 1
     - engaged
   * - ``dwell``
     - 16 unsigned
     - samples since the last engage or release, saturating

For input ``x`` with blank flag ``b``, complex products written out in real parts (``a * c`` means
``(ar cr - ai ci, ar ci + ai cr)`` and ``conj`` negates the imaginary part):

.. code-block:: text

   z18  = sat(rnd(z, 8), 18)                         (16 fractional bits)
   t16  = sat(rnd(t, 8), 16)                         (3 fractional bits)
   p    = z18 * t16                                  (full precision, 19 fractional bits)
   pred = sat(rnd(p, 16), 16)
   u    = b ? pred : x
   v    = sat(u - pred, 16)
   t'   = b ? hold(p, z18) : sat(rnd(p, 8) + (((u << 8) - rnd(p, 8)) >>> m), 24)
   out  = en ? v : u

The section passes ``out``, ``b`` and its ``en`` (as ``prev_en``) to the next section, and section 2
passes ``out`` and ``b`` to the gain stage.
The state then advances: ``t2 = t16``, ``t = t'``, ``v1 = v``. A blanked sample therefore feeds the
section its own prediction ``z0 t[n-1]``, which is ``z0 x[n-1]`` for a steady interferer, so the
recursion stays in phase with it and the block output is zero.

On a blanked sample the predictor advances by ``z0`` scaled to unit magnitude, so it keeps the
interferer's amplitude through a blank of any length. The scale ``gu`` is the third-order expansion
of ``1 / |z0|`` about 1, with the deviation clamped to 1/8:

.. code-block:: text

   az        = z18r^2 + z18i^2                             (32 fractional bits)
   eps       = min(max(2^32 - az, -2^29), 2^29)            (signed, 32 fractional bits)
   e20       = eps >>> 12                                  (signed, 20 fractional bits)
   e2        = (e20 * e20) >>> 20                          (unsigned, 20 fractional bits)
   e3        = (e2 * e20) >>> 20                           (signed, 20 fractional bits)
   gu        = 2^20 + (eps >>> 13) + ((3 * e2) >>> 3) + ((5 * e3) >>> 4)   (unsigned, 20 fractional bits)
   hold(p, z18) = sat(rnd(rnd(p, 8) * gu, 20), 24)         (each component)

Every term left out of the expansion is positive and the shifts round down, so ``gu |z0|`` stays
below 1 + 1e-8 for every zero up to its bound at ``m`` = 1, and a blank never makes the predictor grow. For ``|z0|`` from
0.99 to 1.02, ``gu |z0|`` is within 4e-6 of 1 (at ``m`` = 1 and 2 the zero's bound allows up to 1.061
and 1.031, where it falls at most 1e-4 and 1e-5 short), so over 2,000 blanked samples the product keeps its amplitude
within 1%, apart from the rounding of ``t16``, which can move the prediction of a weak interferer by a
few percent over that time. Fed with ``u = pred`` alone, the predictor would decay by ``|z0|`` per
sample (to 2% of the interferer after 1,000 samples at ``|z0|`` = 0.996), and the section would
release the interferer after the blank.

Unless ``b`` is set, the zero adapts with the gradient of the previous sample (delayed normalized
stochastic gradient), normalized by the leading one of the regressor's envelope, and is held inside
the stability limit of the pole:

.. code-block:: text

   g     = v1 * conj(t2)               (state before it advances, 6 fractional bits)
   L     = index of the leading one of max(env(t2), env(v1) >> 2), 0 when zero
   s     = 2 L + mu_shift
   delta = sat(rnd(g << 24, s), 26)
   over  = z18r^2 + z18i^2 > 2^32 + 2^(30 - m)
   z     = sat(z + delta - (over ? z >>> 10 : 0), 26)

The error term in the normalizer keeps the steps small on noise, where ``t`` is far below ``v``.
Without it the zero of a section that sees no interferer walks past the pole's limit. The bound lets
``|z0|`` settle on the unit circle, where a steady interferer puts it, while the pole ``r z0`` stays
inside. A bound at ``|z0| = 1`` would pull the zero off the interferer, and the predictor multiplies
that error by ``2^m``.

and the envelopes follow, with ``env(c) = max(|cr|, |ci|) + (min(|cr|, |ci|) >> 1)`` (16-bit
unsigned, also used for ``L``):

.. code-block:: text

   ain  = ain  + (((env(u) << 12) - ain)  >>> pow_shift)
   aout = aout + (((env(v) << 12) - aout) >>> pow_shift)

Engage and release use the updated envelopes and ratios with 4 fractional bits. Each sample carries
the engage state that the previous section applied to it (``prev_en``, always 1 into section 0), and
a section engages only behind an engaged section:

.. code-block:: text

   on   = (ain << 4) > aout * engage_ratio
   off  = (ain << 4) < aout * release_ratio
   if not en and not prev_en:                dwell = 0
   elif dwell >= min_dwell and not en and on: en = 1, dwell = 0, engage event
   elif dwell >= min_dwell and en and off:    en = 0, dwell = 0, release event
   else:                                      dwell = min(dwell + 1, 65535)

Without that rule every section would lock onto the strongest interferer while the sections before it
are still disengaged, and all of them would engage together at ``min_dwell``. With it, section ``k``
starts its dwell when section ``k - 1`` engages and by then sees that interferer removed.

On a blanked sample ``z``, ``ain``, ``aout``, ``en`` and ``dwell`` hold. A new ``en`` applies from the
section's next sample. ``m`` is used clamped to 1 to 12 and ``mu_shift`` to 1 to 15. ``pow_shift``
is 0 to 15. A section that is not engaged passes its input on with the same delay and keeps adapting.

A disabled section passes ``x`` as ``out`` with ``prev_en`` = 1 and holds its state cleared. Each engage and release event
latches the section's ``z`` and the output index of the first output sample it affects, which is
``m + 1 + LATENCY`` for an event at sample ``m``, and counts the event. Firmware reads these in the
section's event registers.

The nine sections (three bands by three sections) share one datapath that takes one section per
cycle. A section's read of its state and its write-back are at most eight cycles apart, so the write
lands before the section's next read in the next frame.

Notch shift
~~~~~~~~~~~

A notch is not a pure delay. For the engaged sections of a band with zeros ``z0 = z18 / 2^16`` and
poles ``r z0``, the response at frequency ``f`` from the band center is

.. code-block:: text

   H(f) = product over engaged sections of (1 - z0 e^(-j 2 pi f / fs)) / (1 - r z0 e^(-j 2 pi f / fs))

with ``fs`` = 40 MHz. For a signal with chip period ``Tc`` and the spectrum
``S(f) = Tc sinc^2(f Tc)``, the filtered correlation is

.. code-block:: text

   R(tau) = integral from -fs/2 to fs/2 of S(f) H(f) e^(j 2 pi f tau Tc) df

The code-phase shift ``tau0`` (chips, positive for a delay) is the root nearest zero of
``|R(tau0 - d/2)|^2 = |R(tau0 + d/2)|^2`` for early-late spacing ``d``, and the carrier-phase shift is
``theta = arg R(tau0)``. A signal that passes the block is delayed by ``tau0 Tc`` and rotated by
``theta`` in addition to the fixed latency. Every L1 channel sees nearly the same shift, so firmware
corrects its time solution with it at each engage, release and sweep, using the event registers and
the statistics sets.

This prediction holds exactly for a zero that does not move. An engaged zero keeps adapting, and about
its steady state on the interferer the adaptation is a loop with the gain ``kappa = |t2|^2 / 2^s`` per
sample (``s`` of the adaptation step). It widens the notch at the zero, and the response of each
engaged section becomes

.. code-block:: text

   H(f) = (1 - w)^2 / ((1 - w)(1 - r w) + kappa w^2),     w = z0 e^(-j 2 pi f / fs)

which is the response above times a first-order notch of half-width ``kappa 2^m fs / (2 pi)`` (48 kHz
for a CW at J/N 30 dB with ``m`` = 6 and ``mu_shift`` = 14). ``kappa`` depends on the interferer's
power at the section, which the block does not report, so near the C/A spectrum peak the shift of an
adapting zero is larger than the prediction from the event registers alone.

Gain and requantization
-----------------------

Each band has an 8-bit gain code ``k``, which resets to 160. Its shift is ``g_s = 15 - (k >> 4)``
and its mantissa is ``g_m = MANTISSA[k & 15]`` from this table, which is ``round(128 * 2^(j/16))``:

.. code-block:: text

   128 134 140 146 152 159 166 173 181 189 197 206 215 225 235 245

So one code step is 0.376 dB. For the section 2 output ``y`` (per component) with blank flag ``b``:

.. code-block:: text

   o = b ? 0 : sat(rnd(y * g_m, 10 + g_s), 4)

The gain loop counts non-blanked samples and, over them only, the components with
``|o| >= mag_threshold``. After any non-blanked sample that leaves the sample count at ``2^gw`` or
more (more is possible after a commit that lowers ``gw``), it compares the component count ``c`` with
``T = target << (gw - 7)`` (``target`` is the fraction in units of 1/256 of the ``2^(gw+1)``
components):

.. code-block:: text

   if 8 c > 9 T:   k = max(k - 1, 0)
   elif 8 c < 7 T: k = min(k + 1, 255)

and clears its counts. The new code applies from the next sample. ``gw`` is used clamped to 7 to 15.
With the gain loop off the code holds and the counts are cleared. A commit with ``LOAD_GAIN`` set
loads the code from ``GAIN`` and clears the counts.

The statistics of the gain stage are the output power (sum of ``o_i^2 + o_q^2``, blanked samples as
zero) and the notch output power (sum of ``y_i^2 + y_q^2`` over non-blanked samples), which is the
power after the notches and before the gain.

Configuration and commits
-------------------------

Band configuration registers are staging registers. Reading one returns the staged value. A write
to ``COMMIT`` makes the staged configuration of each band named in its mask active from the first
frame whose accepted strobe comes after the cycle of the write's access phase. The values that become
active are those staged at the end of the cycle of that frame's accepted strobe. Commits written before
the same frame add up, and ``LOAD_GAIN`` applies to the bands of the commits that set it. A band never
runs with half a configuration, and a commit never changes ``LATENCY``.

A commit keeps all state, with these exceptions, each applied before the frame processes:

.. list-table::
   :header-rows: 1

   * - change in the commit
     - effect
   * - DC removal turned on or off
     - ``D`` cleared
   * - blanker turned on
     - ``F`` set to full scale, ``r``, ``nq``, ``p_e``, ``h``, ``q`` and the over-threshold flag cleared
   * - ``pre``, ``post`` or ``max_run`` written with another value while the blanker stays on
     - ``r`` and ``nq`` cleared, which ends an open episode (the written fields are compared, not
       the clamped values)
   * - a notch section enable changed
     - that section's state cleared (``z0`` = 0, disengaged, ``dwell`` = 0)
   * - gain loop turned on
     - gain counts cleared
   * - ``LOAD_GAIN`` set in the commit
     - gain code loaded from ``GAIN``, gain counts cleared

Statistics
----------

A statistics window is ``2^w`` consecutive frames (``STATS_WINDOW``, used clamped to 8 to 24). Each
statistic covers the samples that its stage processes in the window's frames. At the window's last
frame the whole set is latched at once, in the cycle ``a + 24`` of that frame's accepted strobe, with
the output index of the frame in ``STATS_INDEX``, and ``STATS_SEQ`` increments and ``STATS_READY``
sets in the same cycle. The set holds until the next window's end, so firmware reads a consistent set
by checking that ``STATS_SEQ`` did not change over its reads. A write to ``STATS_WINDOW`` restarts the
window with the new ``w`` from the first frame whose accepted strobe comes after the cycle of the
write's access phase. The interrupted window is never latched and its samples are dropped. A write
after the accepted strobe of a window's last frame leaves that window whole, and it is latched. The
first window starts at frame 0.

Powers are reported as window means: input power ``(sum) >> w``, notch output power
``(sum) >> (w + 6)`` and output power ``(sum) >> (w - 8)`` (8 fractional bits), each saturated to 32
bits. ``BLANK_FRAC`` sets when a band's blanked count in the window just latched exceeds
``BLANK_FRAC_THRESHOLD``.

Registers
---------

Every access takes a setup and an access cycle with no wait state. A read returns the value that the
register holds in the setup cycle, and a write takes effect at the end of the access cycle. An
unmapped address returns ``pslverr_o`` and reads as zero, and so does a write to a read-only
register. Address bits 1:0, byte strobes and ``pprot_i`` are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 56

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [31:16] 0xC9A7, [15:8] version 1, [7:0] ``LATENCY`` (15)
   * - 0x004
     - ``STATUS``
     - RW1C
     - sticky: [0] ``STATS_READY``, [1] ``ENGAGE``, [2] ``RELEASE``, [3] ``BLANK_FRAC``, [4]
       ``OVERRUN``, [5] ``CONTINUOUS`` (0)
   * - 0x008
     - ``IRQ_ENABLE``
     - RW
     - [5:0] enable of each status bit (0). ``irq_o`` is the OR of the enabled status bits
   * - 0x00C
     - ``COMMIT``
     - WO
     - [2:0] band mask, [4] ``LOAD_GAIN``. Reads as zero
   * - 0x010
     - ``STATS_WINDOW``
     - RW
     - [4:0] ``w`` (16)
   * - 0x014
     - ``BLANK_FRAC_THRESHOLD``
     - RW
     - [31:0] blanked samples per window (0xFFFFFFFF)
   * - 0x018
     - ``OUT_INDEX_LO``
     - RO
     - output strobes since reset, low word. Reading it latches the high word
   * - 0x01C
     - ``OUT_INDEX_HI``
     - RO
     - high word latched by the last ``OUT_INDEX_LO`` read
   * - 0x020
     - ``STATS_SEQ``
     - RO
     - [31:0] statistics sets latched since reset
   * - 0x024
     - ``STATS_INDEX_LO``
     - RO
     - output index of the last frame of the latched window, low word
   * - 0x028
     - ``STATS_INDEX_HI``
     - RO
     - high word

Band ``n`` (0 for L1, 1 for L2, 2 for L5) has its configuration at ``0x100 + 0x40 n``:

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 56

   * - offset
     - name
     - access
     - fields (reset value)
   * - +0x00
     - ``CTRL``
     - RW staged
     - [0] DC removal, [1] blanker, [2] fixed threshold, [3] clip blanking, [6:4] notch section
       enables, [7] gain loop (0xFB)
   * - +0x04
     - ``DC``
     - RW staged
     - [4:0] ``dc_shift`` (16)
   * - +0x08
     - ``BLANK_THRESHOLD``
     - RW staged
     - [7:0] ``factor`` (0x38), [19:8] ``fixed_threshold`` (2000), [27:24] ``floor_shift`` (8)
   * - +0x0C
     - ``BLANK_EXTEND``
     - RW staged
     - [3:0] ``pre`` (8), [15:8] ``post`` (40), [31:16] ``max_run`` (1024)
   * - +0x10
     - ``NOTCH``
     - RW staged
     - [3:0] ``m`` (6), [11:8] ``mu_shift`` (10), [15:12] ``pow_shift`` (10), [23:16]
       ``engage_ratio`` (0x30), [31:24] ``release_ratio`` (0x20)
   * - +0x14
     - ``NOTCH_DWELL``
     - RW staged
     - [15:0] ``min_dwell`` (4096)
   * - +0x18
     - ``GAIN``
     - RW staged
     - [7:0] gain code loaded by ``LOAD_GAIN`` (160)
   * - +0x1C
     - ``GAIN_LOOP``
     - RW staged
     - [3:0] ``gw`` (10), [6:4] ``mag_threshold`` (4), [15:8] ``target`` (41)
   * - +0x20
     - ``STATE``
     - RO
     - live: [2:0] engaged sections, [15:8] gain code

Band ``n`` has its latched statistics at ``0x200 + 0x40 n``, all read-only:

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - offset
     - name
     - content
   * - +0x00
     - ``IN_POWER``
     - mean input power
   * - +0x04
     - ``CLIPPED``
     - samples with a clipped component
   * - +0x08
     - ``BLANKED``
     - blanked samples
   * - +0x0C
     - ``PULSES``
     - pulses started
   * - +0x10
     - ``NOTCH_POWER``
     - mean notch output power
   * - +0x14
     - ``OUT_POWER``
     - mean output power
   * - +0x18
     - ``GAIN_STATE``
     - [7:0] gain code, [10:8] engaged sections, at the end of the window
   * - +0x1C + 8 k
     - ``Z0_I`` of section ``k``
     - ``z`` real part at the end of the window, sign-extended
   * - +0x20 + 8 k
     - ``Z0_Q`` of section ``k``
     - ``z`` imaginary part

Section ``s = 3 n + k`` has its event registers at ``0x300 + 0x20 s``, all read-only:

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - offset
     - name
     - content
   * - +0x00
     - ``EVENT``
     - [0] engaged now, [1] last event was an engage, [15:8] events since reset, modulo 256
   * - +0x04
     - ``EVENT_Z0_I``
     - ``z`` real part at the last event, sign-extended
   * - +0x08
     - ``EVENT_Z0_Q``
     - ``z`` imaginary part
   * - +0x0C
     - ``EVENT_INDEX_LO``
     - output index of the first output sample the last event affects, low word
   * - +0x10
     - ``EVENT_INDEX_HI``
     - high word

An event record changes only at an event. Firmware reads ``EVENT`` before and after the other words
and reads again if the count moved. This check holds only while ``min_dwell`` is at least 1 (with 0 a
section can have an event on every sample, so the count never stands still over a read) and fewer
than 256 events of the section come between two reads.

Interrupt
---------

The status bits are sticky and cleared by writing one. ``STATS_READY`` sets with each latched set,
``ENGAGE`` and ``RELEASE`` with any section's event, ``BLANK_FRAC`` as described under statistics,
``OVERRUN`` with a dropped strobe and ``CONTINUOUS`` with a blanker episode that trips at ``max_run``. A
status bit that sets in the cycle of a write that clears it stays set.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - contents
   * - ``cph_aj_in``
     - ADC port registers, strobe check, frame pulse and frame index, DC removal, input power and clip
       counts
   * - ``cph_aj_blank``
     - predictor, envelope, floor, thresholds, run bound, pulse count, look-ahead line and post
       extension
   * - ``cph_aj_notch``
     - the nine sections on one datapath, section state, engage and release, events
   * - ``cph_aj_quant``
     - gain, rounding and saturation, gain loop, output and notch powers, output strobe and count
   * - ``cph_aj_regs``
     - APB slave, staging and commits, statistics window and latch, status and interrupt

For accepted strobe ``f`` in cycle ``a``, ``cph_aj_in`` raises the frame pulse in cycle ``a + 1``.
The register block presents the active configuration and the frame control (commit mask, the bands
that load their gain code, last frame of a window, window restart) from cycle ``a + 2`` until the next
frame's ``a + 2``. The restart flag is set in the first frame after a write to ``STATS_WINDOW``, and
each unit then clears its window sums before it processes that frame. Each unit starts its frame in
cycle ``a + 2``. A sample port between units is a register that changes once per
frame, between cycles ``a + 2`` and ``a + 9``, and its consumer takes it at ``a + 2`` of the next
frame. The notch output is the exception: section 2 writes back as late as ``a + 18``, so
``cph_aj_notch`` presents the section 2 output that the gain stage needs in frame ``f`` (sample
``f - 15``, processed in frame ``f - 2``) stable from ``a + 2``. The blanker entry of frame ``f``
reads ``z18`` and ``en`` of section 0 of its band as written back in frame ``f - 1``, and
``cph_aj_in`` reads whether the entry of frame ``f - 1`` had a hit or left ``p_e`` above zero. Each unit's
window statistics change only while it processes a window's last frame, and settle before cycle
``a + 24``, where the register block latches them.

Targets
-------

The C/N0 loss is measured on a C/A signal (L1) or an L5 signal at 45 dB-Hz, from the prompt
correlation of the block's 4-bit output with the true code and carrier over at least 200 dumps of
1 ms, against the same signal and noise with no interference through the block with every mitigation
off.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - target
     - measured by
   * - latency
     - exactly ``LATENCY`` samples in every mode, through mode changes and commits, and the output
       strobe spacing equal to the input's
     - ``aj-top::test_latency_every_mode``, ``aj-top::test_mode_changes_mid_stream``,
       ``aj-top::test_commit_at_strobe_edge``, ``aj-top::test_strobe_spacing``
   * - no interference, every mitigation on
     - at most 0.2 dB loss; no section engaged and at most 1e-4 of samples blanked on noise at the
       default settings
     - ``aj-targets::test_no_interference``
   * - one CW interferer, J/N 20 to 50 dB, 0.5 to 18 MHz from the band center
     - at most 1.5 dB loss once engaged; with the mitigation off the loss matches
       ``10 log10(1 + (J/N)(fs/Rc) sinc^2(fJ/Rc))`` within 1 dB, and is at least 10 dB wherever that
       formula gives more than 11 dB
     - ``aj-targets::test_one_cw``, ``aj-targets::test_one_cw_mitigation_off``
   * - three CW interferers in one band, J/N 40 dB each, at least 1 MHz apart
     - at most 2.5 dB loss
     - ``aj-targets::test_three_cw``
   * - CW switched on at J/N 50 dB, blanker on
     - engaged, and the power after the notches and before the gain within 1 dB of the
       interference-free level at the same point, within 10,000 samples
     - ``aj-targets::test_cw_switch_on``
   * - CW swept at 1 MHz per ms over 10 MHz, J/N 40 dB
     - at most 3 dB loss while it sweeps
     - ``aj-targets::test_swept_cw``
   * - pulse pairs on L5 (Gaussian, 3.5 us wide, 12 us apart, 7,200 pairs per second), peak J/N 30 to
       60 dB
     - loss at most 0.5 dB above ``10 log10(1 / (1 - duty))`` and at most 1.5 dB at the default
       settings; the blanked count within the bound that the model computes from the pulse envelope,
       threshold, ``pre`` and ``post``; every pulse counted exactly once
     - ``aj-targets::test_pulse_pairs``
   * - blanking ends, every pattern of hits
     - every episode blanks only samples ``a - pre`` to ``a + max_run - 2 + post`` of its start ``a``;
       after a pulse on an engaged zero the blanked fraction is back at its no-interference level
       within ``max_run + pre + post`` samples of the pulse's first raw sample; in any window of
       ``max_run + post + 31`` samples at most ``max_run - 1 + pre + post`` blanked
     - ``aj-top::test_blank_ends_after_pulse_on_cw``, ``aj-top::test_long_pulses_engaged_zero``, the
       window assertion of ``cph_aj_blank``
   * - CW at J/N 40 dB on L5 together with the pulse pairs at peak J/N 60 dB
     - at most 2.5 dB loss, and the notch stays engaged through every blank
     - ``aj-targets::test_cw_and_pulses``
   * - notch shift
     - the code-phase and carrier-phase change that the engine measures when a section engages (C/A
       at 0.5 and 2 MHz, L5 at 1 MHz, 1-chip spacing) matches the specification's prediction within
       10% or 1 ns, whichever is larger
     - ``aj-system::test_notch_shift_500khz``, ``aj-system::test_notch_shift_2000khz``,
       ``aj-targets::test_notch_shift_model``

The long runs of the C/N0 targets use the reference model. The first 20,000 samples of every case also
run on the RTL, and every output sample is matched with the model (``aj-targets::test_rtl_matches_model``).
Test names are ``folder::test``, where the folder is ``dv/aj/top`` (``aj-top``), ``dv/aj/targets``
(``aj-targets``) or ``dv/aj/system`` (``aj-system``).
