Timing recovery
===============

Timing recovery (``jd_timing``) turns the gained samples of every channel,
nominally two per symbol, into symbol interpolants at the channel's own symbol
instants. Each channel has a 32-bit NCO that is stepped once per sample. The
NCO decides whether the sample interval contains a symbol instant (a strobe),
a mid-symbol instant, neither (a skip) or both (a stuff), and gives the
fractional interval of the instant. A cubic Farrow interpolator, with
coefficients fitted to the signal band, computes at most one interpolant per
pass from a four-sample history. A Gardner
detector compares each strobe with the previous strobe and the mid-symbol
interpolant between them, and a second-order loop with power-of-two mantissa
gains moves the NCO. The detector output reaches the loop through the error
queue (``jd_ctx_queue``), so the loop delay is exactly D = ``LOOP_DELAY`` = 3
symbols at any spacing.

Every pass leaves the unit ``TIMING_LATENCY`` = 12 cycles after it enters, with
at most one symbol. The loop-hold bit of the pass does not affect timing
recovery.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``agc_timing_pass_s0``
     - in
     - ``gained_pass_t`` from gain control
   * - ``timing_derotator_pass_s12``
     - out
     - ``symbol_pass_t`` toward the derotator, 12 cycles after the input
   * - ``timing_regs_status_s12``
     - out
     - ``timing_status_t`` for the SYMBOL_COUNT register, with the output pass
   * - ``frame_timing_hold``
     - in
     - ``timing_hold_write_t`` from the frame sync (its Y10, stage 22 here)
   * - ``ingress_ctx_clear``
     - in
     - channel clear, to both banks, the error queue and the hold pair

The parameter ``CHANNELS`` (default ``NUM_CHANNELS``) sets the depth of the
banks, the error queue and the hold pair.

Formats
-------

Values are two's complement integers. The table gives each integer's width and
its weight in signal units (unit symbol energy at the derotator output).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Quantity
     - Bits
     - Meaning
   * - input sample S (I, Q)
     - 16
     - Q4.12, value S / 4096
   * - history sample X (I, Q)
     - 9
     - Q2.7 at history level h = 0, value X · 2\ :sup:`h` / 128
   * - fraction U
     - 15
     - unsigned, fractional interval U / 32768
   * - interpolant Y (I, Q)
     - 16
     - Q4.12, value Y / 4096
   * - Gardner word G (I, Q)
     - 7
     - Q2.5, value G / 32
   * - timing error E
     - 7
     - Q3.4, value E / 16
   * - NCO phase P
     - 32
     - unsigned, one symbol is 2\ :sup:`32`
   * - integrator F
     - 21
     - per-sample step correction in units of 16 NCO LSBs

In the formulas, a >> k is an arithmetic right shift (rounding toward minus
infinity), sat\ :sub:`w`\ (a) clamps a to the range of a w-bit signed integer,
and all other arithmetic is exact on integers unless a modulus is given.

Context
-------

The context is held in two banks and the error queue. For a channel that
was not written since reset or its last clear, each bank returns its clear
word and the queue returns zero errors, which is the default in every
field.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Field
     - Bits
     - Meaning
   * - NCO bank (``timing_nco_ctx_t``)
     - 113
     -
   * - ``nco``
     - 32
     - NCO phase P at the start of the next sample
   * - ``integrator``
     - 21
     - loop integrator F
   * - ``symbol_count``
     - 6
     - count n of the next symbol, modulo 64
   * - ``history[0..2]``
     - 54
     - X of the last three samples, ``history[0]`` the newest
   * - Gardner bank (``timing_gardner_ctx_t``)
     - 29
     -
   * - ``strobe_previous``
     - 14
     - G of the last strobe (I, Q)
   * - ``mid_previous``
     - 14
     - G of the last mid-symbol interpolant (I, Q)
   * - ``mid_valid``
     - 1
     - a mid-symbol interpolant was stored since the last strobe
   * - error queue
     - 28
     - four slots of E, slot n mod 4 holds the error of symbol n
   * - hold pair
     - 2
     - hold h of the symbols with n even and odd, written by the frame sync
   * - total
     - 172
     - ``TIMING_CONTEXT_BITS``, equal to ``TIMING_CONTEXT_BUDGET``

The widths are set by the accuracy target. A 9-bit history sample has a
rounding noise 45.6 dB below the per-component signal power at the timing
input (1 / (2K\ :sup:`2`) with the CORDIC gain K), so the stored samples add
0.006 dB to the noise at 17 dB Es/N0 and 0.024 dB at 23 dB when the strobe
falls on a sample, and less between samples. The fixed-point interpolant
matches the real-valued cubic interpolator to within that rounding. The cubic
interpolator itself is not exact, and a floating-point model only reproduces
its error if it uses the same coefficients (see `Interpolator
coefficients`_). The Gardner words feed only the detector, whose own noise at
10 dB Es/N0 is far above the 7-bit rounding. The integrator covers a rate
offset of ±0.78 % with a resolution of 7.5 × 10\ :sup:`-9` per sample.

Gardner word level
~~~~~~~~~~~~~~~~~~

The Gardner error is the product of two words, so its gain follows the square
of the symbol amplitude, which gain control sets by ``gain_target``. At a
target of -128 (-12 dB) a word of G / 32 would hold a symbol in about 3 bits
and the detector would give 1/16 of its gain at unit energy. With a fixed
shift of 7, QPSK carriers at 14 dB Es/N0 with offsets of 0.01 to 0.03 cycle
per symbol at targets of -80 to -128 reached phase lock late or never, even
with the frequency estimator's terms rounded (a run of the bit-accurate model
on the inputs of such a case, outside ``make test``), and with the words
following the target ``top_handoff_low_target_offset`` locks every channel
within its bound of four frames.
The words are therefore taken with a shift g that follows the target in
steps of one bit of amplitude,

.. code-block:: text

   k = (gain_target + 8) >>> 4       half octaves of power, -8 .. 8, formed in 9 bits
   g = 7 + ((k + 2) >>> 2)            5 for k = -8, -7, 6 for -6 .. -3, 7 for -2 .. 1,
                                      8 for 2 .. 5, 9 for 6 .. 8

so a word holds a symbol at 0.65 to 1.28 of its size at unit energy (the
ends at the targets on either side of each step, such as -40 and -41) and the detector gain lies
within 0.42 to 1.65 of that at unit energy at every target. Between two
adjacent targets at a step of g the gain changes by a factor of 3.9, which
the timing loop's margin takes. The stored words (``strobe_previous``,
``mid_previous``) keep their 7 bits, so the context is unchanged.

A commit that changes ``gain_target`` changes g from the next pass on, while
the signal level follows by the gain control's steps over the blocks after
the commit. Until it has, the detector gain is off by the factor of the level
step squared, and a word can saturate (a commit from 0 to -128 saturates the
words of a QPSK symbol at g = 5 until the level has fallen by 6 dB). The
timing loop then runs faster or slower for those blocks, as it would with
loop gains changed by the same factor.

History level
~~~~~~~~~~~~~

The history samples hold the gained input at a fixed grid of 2\ :sup:`-7`
signal units up to ±2 at unit energy, where a symbol's component at the
timing input (1/K of the derotated symbol, K the CORDIC gain) and the peaks
of its pulses stay far inside that range. Above unit energy the symbols
grow by 2\ :sup:`t/64` at a target t, so at a target of 127 (3.96 signal
units) a large share of the samples of a 9-bit word at that grid would
saturate (about half of the samples of an 8PSK carrier, by a reckoning of
raised-cosine samples outside the project's models). Each component is
clipped alone, which turns an 8PSK symbol toward its decision boundary, and
the timing loop works on clipped samples. The
samples are therefore taken at a coarser grid above unit energy, in the same
steps as the Gardner words, with the level

.. code-block:: text

   h = max(0, g - 7) = max(0, (k + 2) >>> 2)    0 up to a target of 23, 1 from 24 to 87,
                                                 2 from 88 to 127

where k and g are those of `Gardner word level`_. A history sample then
holds ±2\ :sup:`1+h` signal units at a grid of 2\ :sup:`h-7`, and the
interpolant is scaled back by 2\ :sup:`h` (step 4). At every target the
range is at least 1.56 times the symbol amplitude 2\ :sup:`t/64` (the ends at
23 and 87), where the timing input's largest symbol component is 0.66 of it
for 64-QAM, 0.61 for 8PSK and 0.43 for QPSK. From a target of 0 up the
rounding grid is at most 1.54 times that of unit energy against the symbol
(the ends at 24 and 88), so the rounding noise stays at least 41.8 dB under
the per-component signal power, where it is 45.6 dB at unit energy. From a
target of -128 to 23 nothing changes. The context is unchanged: each stored word keeps its 9 bits and its
level is that of the pass that stored it.

A commit that changes ``gain_target`` across a step of h changes the grid of
the arriving samples from the next pass on, while the three stored samples
keep theirs, so the interpolants of the next three samples mix two grids and
are off by a factor of 2 or 4 (h changing by 1 or 2) in the older samples'
part. Under frame lock a commit applies near pilot 16, so those interpolants
are pilots, on which the phase loop coasts, but they enter the coherent
pilot sum, the estimator's products and the gain control's block. The signal
level follows the new target by the gain control's block steps, so after a
commit from a high target to a low one the history clips as it did before
this level was added until the level has come down.

Compared with the words of release 1.0 (10-bit history samples, 8-bit
Gardner words and a 9-bit error with two fewer bits of loop gain), these widths
cost the symbol MER in the table below. You can measure it with::

   python3 dv/model/cut_study.py

which runs the timing recovery of the bit-accurate model with both sets of
words on the same received samples. It takes about 6 minutes on two cores
(``--jobs``) and is not part of ``make test``. Each run sends 60,000 random
symbols through the raised-cosine pulse of the plant (roll-off 0.35) at two
samples per symbol, at a random timing offset and without a rate offset, and
adds white noise at the sample rate as the plant does. The samples enter at
the level of a settled gain control, and the loop runs at the default gains.
The MER of the strobes from symbol 4,000 on is taken against the sent symbols
with a fitted complex gain. The loss is the MER with the words of release 1.0
minus the MER with the present words on the same run, and the standard error
is that of its mean over the runs. The last column gives the loss when only
the history samples are cut.

.. list-table::
   :header-rows: 1

   * - Operating point
     - Runs
     - Mean loss (dB)
     - Standard error (dB)
     - Largest loss (dB)
     - History alone (dB)
   * - QPSK, 10 dB
     - 12
     - 0.006
     - 0.002
     - 0.015
     - 0.001
   * - 8PSK, 14 dB
     - 12
     - 0.006
     - 0.002
     - 0.015
     - 0.002
   * - 16-QAM, 17 dB
     - 12
     - 0.011
     - 0.001
     - 0.016
     - 0.005
   * - 64-QAM, 23 dB
     - 24
     - 0.043
     - 0.003
     - 0.073
     - 0.016
   * - 64-QAM, 26 dB
     - 24
     - 0.085
     - 0.008
     - 0.138
     - 0.034

The loss grows with Es/N0, because the rounding stays while the channel's
noise falls. The history samples give about 40 % of the 64-QAM loss, close to
the rounding noise above, and the Gardner words and the coarser error the
rest. The script fails when a run slips a symbol, when the MER of a run lies
more than 1.5 dB under its Es/N0, and when a standard error is above both a
third of its mean and 0.01 dB. The accuracy targets (b) and (c) are measured
from the derotator on and do not include timing recovery.

Per-sample operation
--------------------

A drain pass (``valid`` and ``drain``) reads and writes no context, leaves the
unit with ``strobe`` clear and a zero symbol, and raises no status. Every other
valid pass of channel c with sample S runs the steps below on the context
(P, F, n, X\ :sub:`-1`, X\ :sub:`0`, X\ :sub:`1`) where X\ :sub:`1` =
``history[0]``, X\ :sub:`0` = ``history[1]`` and X\ :sub:`-1` =
``history[2]``.

1. Round the arriving sample, separately for I and Q, with the history level
   h of the pass's power target (`History level`_):
   X\ :sub:`2` = sat\ :sub:`9`\ ((S + 2\ :sup:`4+h`) >> (5 + h)), which is
   sat\ :sub:`9`\ ((S + 16) >> 5) at h = 0.

2. Form the step T = 2\ :sup:`31` + 16·F and the advanced phase
   P' = (P + T) mod 2\ :sup:`32`.

3. Find the instants. The boundaries are the multiples of 2\ :sup:`31` in the
   unwrapped phase. A boundary that is a multiple of 2\ :sup:`32` is a strobe,
   the others are mid-symbol instants. The instants of this sample are the
   boundaries B with P ≤ B < P + T. Let R = P mod 2\ :sup:`31` and
   D1 = (2\ :sup:`31` - R) mod 2\ :sup:`31` (the distance to the first
   boundary), and

   * first = (D1 < T), second = (D1 + 2\ :sup:`31` < T), both compared as
     unsigned integers,
   * the first boundary is a strobe if bit 31 of P differs from (R = 0), that
     is if bit 31 of (P + D1) mod 2\ :sup:`32` is zero.

   With neither instant the sample is a skip and no interpolant is computed.
   With one instant, it is computed with U = D1 >> 16. With two instants (a
   stuff), only the strobe is computed, with U = D1 >> 16 if the strobe is the
   first boundary and U = 32767 if it is the second. The mid-symbol instant of
   a stuff is dropped.

4. Interpolate, separately for I and Q, in exactly this order, on the doubled
   samples W\ :sub:`k` = 2·X\ :sub:`k`:

   .. code-block:: text

      S1 = -46·W-1 -  32·W0 + 97·W1 - 24·W2
      S2 =  68·W-1 - 127·W0 + 63·W1 +      W2
      S3 = -22·W-1 +  63·W0 - 64·W1 + 23·W2
      V1 = (S1 + 8) >> 4
      V2 = (S2 + 8) >> 4
      V3 = (S3 + 8) >> 4
      B  = 2·V2 + ((V3·U) >> 14)
      C  = 2·V1 + ((B·U) >> 15)
      Z  = (C·U) >> 12
      Y  = sat16(2^h · (16·W0 + ((Z·21845 + 65536) >> 17)))

   W\ :sub:`k` has the grid of the 10-bit history samples of release 1.0, so
   the rows, their rounding and the bounds below are those of that release.

   V1 and V3 fit 14 signed bits and V2 fits 15. B and C always fit 16 signed
   bits (at most 16,546 and 14,542 in magnitude). The constant
   21845 / 2\ :sup:`17` stands for 1/6. The factor 2\ :sup:`h` returns the
   interpolant to the Q4.12 grid of the input, so at h = 1 and 2 its lowest
   one or two bits are zero. The interpolant lies at U / 32768 of
   the way from the sample of X\ :sub:`0` to the sample of X\ :sub:`1`. The Gardner word of the
   interpolant is G = sat\ :sub:`7`\ ((Y + 2\ :sup:`g-1`) >> g), with the shift g
   of the pass's power target (`Gardner word level`_): 5 from a target of -128
   to -105, 6 to -41, 7 to 23, 8 to 87 and 9 from 88 up.

5. If a mid-symbol interpolant was computed, store its G in
   ``mid_previous`` and set ``mid_valid``.

6. If a strobe was computed, it is symbol n:

   a. Read the error queue with count n. It returns E\ :sub:`old`, the error of
      symbol n - 4, or zero for the first four symbols after a reset or a
      clear.
   b. Apply the loop update with the gains α = (m\ :sub:`α`, x\ :sub:`α`) and
      β = (m\ :sub:`β`, x\ :sub:`β`) of ``configuration.timing_alpha`` and
      ``configuration.timing_beta``:

      .. code-block:: text

         K  = shift(mα·Eold, 28 - xα), taken modulo 2^32 as a signed 32-bit value
         P' = min(max(P' + K, 1), 2^32 - 1)     P' unsigned, before the wrap
         F  = sat21(F + shift(mβ·Eold, 24 - xβ))

      where shift(a, k) is a·2\ :sup:`k` for k ≥ 0 and a >> -k for k < 0.
      The proportional path is a phase step of α·e symbols, the integral path
      adds β·e symbols per symbol to the step of each sample. After a strobe,
      P' is the distance past the strobe boundary and is below T. The limit
      keeps the phase step from carrying the NCO back across that boundary,
      which would produce the same symbol twice, or across the next strobe
      boundary.
   c. Compute the Gardner error. If ``mid_valid`` is set, with
      G\ :sub:`p` = ``strobe_previous``, G\ :sub:`m` = ``mid_previous`` and
      G\ :sub:`n` the G of this strobe:

      .. code-block:: text

         e = Gm.i·(Gn.i - Gp.i) + Gm.q·(Gn.q - Gp.q)
         E = sat7((e + 32) >> 6)

      otherwise E = 0. Write E into the error queue with count n, or 0 when
      the hold pair holds h = 1 for bit 0 of n. A positive E means the
      strobes are late, and the positive phase step makes the next ones
      earlier.
   d. Store G\ :sub:`n` in ``strobe_previous``, clear ``mid_valid`` and set
      n = (n + 1) mod 64.

7. Write back P', F, n and the history (X\ :sub:`0`, X\ :sub:`1`,
   X\ :sub:`2`) with X\ :sub:`2` as ``history[0]``.

Step 5 and step 6 never both apply to one pass. The events of a sample use P
and F as read, and the loop update of step 6 acts from the next sample on.
The mid-symbol interpolant dropped by a stuff makes ``mid_valid`` clear at
the next strobe, so that symbol's Gardner error is zero, whichever of the two
instants came first.

Output
------

Every pass leaves with its fields unchanged except these:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Value
   * - ``strobe``
     - 1 if step 6 ran
   * - ``symbol_count``
     - n before the increment of step 6d (the strobe's symbol number), or the
       unchanged n of a pass without a strobe, or 0 for a drain pass
   * - ``symbol``
     - Y of the strobe (I, Q), or zero without a strobe

``timing_regs_status_s12`` is valid for every non-drain pass, with the pass's
channel and ``strobe``.

Pipeline
--------

Stage k is the k-th cycle after the pass enters. The table lists what each
stage does for a non-drain pass.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - NCO bank read, history level h of the pass, rounding of the arriving
       sample
   * - 1
     - NCO context (or zero), T, P + T, D1
   * - 2
     - instants and U, error queue read with count n on a strobe, products of
       the Farrow coefficients with each history sample
   * - 3
     - E\ :sub:`old`, m·E\ :sub:`old` and the shifts of both gains, S1 to S3
       and V1 to V3
   * - 4
     - loop update, V3·U
   * - 5
     - NCO bank write, B
   * - 6
     - B·U
   * - 7
     - C
   * - 8
     - C·U
   * - 9, 10
     - Z·21845 by shifts and adds
   * - 11
     - Y with the factor 2\ :sup:`h`, Gardner bank read
   * - 12
     - output pass, Gardner bank data, G and the differences
   * - 13
     - Gardner products, Gardner bank write
   * - 14
     - E
   * - 15
     - hold pair read, error queue write with count n

The NCO bank is read in stage 0 and written in stage 5, the Gardner bank read
in stage 11 and written in stage 13, both inside the five-cycle window of the
bank. The error queue is read only by strobe passes, once per symbol. Its write
in stage 15 is 13 cycles after the read of the same symbol in stage 2, inside
the queue's limit of 16 cycles, so the error of symbol n is applied at symbol
n + 4 at every spacing.

Multipliers
-----------

Six multipliers of 16x16 or smaller form the Horner products V3·U, B·U and
C·U on I and Q, and two 7x8 multipliers form the Gardner products. The loop
gains, the Farrow coefficients, the constant 21845 and every other constant
product are shifts and adds.

Interpolator coefficients
-------------------------

The interpolant is a cubic polynomial in the fraction u = U / 32768,
Y = X\ :sub:`0` + c\ :sub:`1`·u + c\ :sub:`2`·u\ :sup:`2` +
c\ :sub:`3`·u\ :sup:`3`, where each c\ :sub:`k` is a weighted sum of the four
history samples. The weights are those of step 4 divided by 96:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Row
     - X\ :sub:`-1`
     - X\ :sub:`0`
     - X\ :sub:`1`
     - X\ :sub:`2`
   * - c\ :sub:`1` × 96
     - -46
     - -32
     - 97
     - -24
   * - c\ :sub:`2` × 96
     - 68
     - -127
     - 63
     - 1
   * - c\ :sub:`3` × 96
     - -22
     - 63
     - -64
     - 23

The weights are not those of Lagrange interpolation. They minimize the mean
squared interpolation error of a signal with the power spectrum of the
raised-cosine pulse of the plant (roll-off 0.35) at two samples per symbol,
averaged over the fraction, and are then rounded to multiples of 1/96 and
improved one step at a time. Y equals X\ :sub:`0` at u = 0 as before, but not
X\ :sub:`1` at u = 1. The rounding costs 0.02 dB of interpolation error. The
rows are derived by ``dv/model/farrow_design.py``, which also prints the
bounds of B and C. Compared with cubic Lagrange, the interpolation error at
u = 1/2 falls from -28.6 dB to -36.3 dB of the signal power, and the
effective SNR of 64-QAM strobes at Es/N0 = 26 dB rises from 24.95 dB to
26.57 dB (``python3 dv/model/farrow_design.py report``). The measurement is
described in the accuracy targets chapter.

Hold pair
---------

The hold pair lets the frame sync stop the loop over the classification
window of a blind frame and over a held payload (see the frame sync chapter).
It is two flops per channel outside the banks, entry b holding h for the
symbols whose count n has bit 0 equal to b. The frame sync writes entry
(n mod 2) of the channel with the h of a pass of symbol n at its Y10, which is
stage 22 of that pass here, and the new value can be read from the next cycle.
The symbol n + 2 reads the entry at stage 15 and zeroes its E when h is 1.

The read always sees the write of symbol n and never that of symbol n + 2.
Symbols n and n + 2 come from three different sample passes, at least eight
cycles apart, so the read at stage 15 of n + 2 falls no earlier than stage 23
of n. Symbol n + 2 writes its own entry only at its own stage 22, after its
read. Symbol n + 1 uses the other entry. No forwarding is needed, and the
result does not depend on the spacing of the channel's passes. A channel clear
zeroes both entries, and a reset zeroes the whole pair.

The hold only zeroes the words that enter the queue, so the loop keeps its
integrator F, runs the NCO at that rate and applies no kick while it holds.

Checks
------

The bound checker ``jd_timing_checker`` asserts that the output follows the
input by exactly ``TIMING_LATENCY`` cycles with the same channel and drain
flag, that a drain pass writes no context and leaves without a strobe or a
status, that every strobe of a channel carries the symbol count that follows
the previous strobe's, that the error queue is read only by strobe passes, and
that it is written exactly 13 cycles after each read with the same channel and
count, that a symbol whose hold-pair entry is set writes a zero error, and
that every strobe has its lowest h bits zero for the history level h of its
target unless it is saturated at 32,767. The frame sync checker asserts that
every frame pass writes the hold pair with its own channel and symbol-count
parity, and sets h only for a locked pass of a blind channel. ``jd_timing_nco_checker`` asserts that a stuff computes its strobe and
no mid-symbol interpolant, that a skip computes nothing, and that no pass
computes two interpolants.

Verification
------------

The unit testbench ``dv/unit/timing`` drives ``jd_timing`` with raised-cosine
QPSK at two samples per symbol and compares every output pass, every Gardner
bank write and every error queue write bit for bit with an integer model of
this chapter in the testbench. Channels must acquire from eight timing offsets
and track a sample-rate offset of ±0.2 %, with no decision error in the last
1,000 strobes and an error vector below 0.1 rms. The testbench also checks the
loop delay, the isolation of a channel among others and the hold pair.

For the Gardner word and history levels, channels at the targets -40, -41,
-104, -105, -128, 23, 24, 87, 88 and 127, and one channel whose target changes
with every pass, take every history word and a few beyond its range, each at
the level of its pass, with zero loop gains. The fraction then stays at 0 and
each interpolant is 2\ :sup:`5+h` times a history word, which reaches every
history word and saturated samples at each level, the ties of shifts 6 to 9
and saturated words at every shift. The same targets must then acquire QPSK
at the power of the target, and 8PSK and 64-QAM must acquire at the ends of
levels 1 and 2 (targets 24, 87, 88 and 127) without a saturated history
sample. A second ``jd_gardner`` alone rounds interpolants at the ties of
every shift, at both ends of the 7-bit word and at the ends of the 16-bit
range, at each of these targets and at every other target. You can run the test with ``make build/test/unit/timing/1/result``
or in Verilator with ``make build/verilator/unit/timing/1/result``.
