SNR, hold buffer and demapper
=============================

The output section turns every derotated symbol into one output beat. Three
units do the work in a fixed-latency pipeline:

* the SNR unit (``jd_snr``) measures \|w\|\ :sup:`2` for gain control, keeps a
  decision-directed noise estimate per channel, forms the LLR scale
  1/σ\ :sup:`2` from it and assembles ``output_pass_t``,
* the hold buffer (``jd_hold_buffer``) delays every symbol of a channel by
  K = ``HOLD_DEPTH`` = 143 symbols, so that the constellation of its frame is
  known when it leaves, and picks that constellation,
* the demapper (``jd_demapper``) computes the max-log LLRs, the hard decision
  and TUSER, and hands one ``egress_entry_t`` per pass to the egress.

Every valid pass travels through all three units with the same latency,
whether or not it carries a symbol, so that it retires at the egress. The
stage names below are cycles of the symbol section (sN is cycle YN, and the
derotator output is Y10).

.. list-table::
   :header-rows: 1

   * - Unit
     - Input
     - Output
     - Latency (cycles)
   * - ``jd_snr``
     - Y10
     - Y24 (power to gain control at Y13)
     - 14 (``SNR_LATENCY``)
   * - ``jd_hold_buffer``
     - Y24
     - Y29 (status at Y26)
     - 5 (``HOLD_LATENCY``)
   * - ``jd_demapper``
     - Y29
     - Y42
     - 13 (``DEMAPPER_LATENCY``)

Pass kinds
----------

A *symbol pass* has ``valid`` and ``strobe`` set and ``drain`` clear. A *drain
pass* has ``valid`` and ``drain`` set. Every other valid pass is an *idle
pass*. An idle pass reads and writes no context and no hold buffer slot and
retires without a beat. A drain pass reads the SNR bank but never updates it,
and only reads the hold buffer.

In the formulas, ``a >> k`` is an arithmetic right shift (floor), ``|a|`` is
the magnitude, and ``clamp(a, lo, hi)`` limits a to [lo, hi]. Every
intermediate value is exact unless a shift or clamp is written.

Ports
-----

.. list-table:: jd_snr
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``derotator_snr_pass_s10``
     - in
     - ``rotated_pass_t`` from the derotator
   * - ``frame_snr_flags_s10``
     - in
     - ``frame_flags_t`` of the same pass from the frame sync
   * - ``detector_snr_phase_lock_s14``
     - in
     - phase lock of the same pass from the phase detector, four cycles later
   * - ``ingress_ctx_clear``
     - in
     - ``channel_clear_t``
   * - ``snr_agc_power_s13``
     - out
     - ``power_measure_t``, one per symbol pass
   * - ``snr_hold_pass_s24``
     - out
     - ``output_pass_t``, one per valid pass
   * - ``snr_regs_status_s24``
     - out
     - ``snr_status_t``, one per symbol pass

.. list-table:: jd_hold_buffer
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``snr_hold_pass_s24``
     - in
     - ``output_pass_t`` from the SNR unit
   * - ``ingress_ctx_clear``
     - in
     - ``channel_clear_t``
   * - ``hold_demapper_pass_s29``
     - out
     - ``held_pass_t``, one per valid pass
   * - ``hold_regs_status_s26``
     - out
     - ``output_status_t``, one per symbol or drain pass

.. list-table:: jd_demapper
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``hold_demapper_pass_s29``
     - in
     - ``held_pass_t`` from the hold buffer
   * - ``demapper_egress_entry``
     - out
     - ``egress_entry_t`` at Y42, one per valid pass

At the top level, ``derotator_snr_pass_s10`` takes
``derotator_symbol_pass_s10``, ``frame_snr_flags_s10`` takes
``frame_symbol_flags_s10``, ``detector_snr_phase_lock_s14`` takes
``detector_output_phase_lock_s4``, ``snr_agc_power_s13`` drives gain
control's ``snr_agc_power_p0``, ``snr_regs_status_s24`` drives
``snr_regs_status``, ``hold_regs_status_s26`` drives ``output_regs_status``
and ``demapper_egress_entry`` drives the egress input of the same name.

Context
-------

The section owns two context banks (``jd_ctx_bank``), 39 bits per channel in
all (``OUTPUT_CONTEXT_BITS`` = ``OUTPUT_CONTEXT_BUDGET``). The symbols in the
hold buffer are a data delay line and are not counted.

.. list-table:: SNR bank (``snr_ctx_t``), read at Y17, written at Y22
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``spare``
     - 1
     - written 0 and never read, so that the 16-bit word is kept in a
       register-file macro rather than in flops
   * - ``noise.exponent``
     - 4
     - exponent e of the noise estimate
   * - ``noise.mantissa``
     - 11
     - mantissa m of the noise estimate

.. list-table:: Hold bank (``hold_ctx_t``), read at Y24, written at Y26
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``fill``
     - 8
     - symbols held, 0 to K
   * - ``write_slot``
     - 8
     - slot of the next write, 0 to K
   * - ``parity``
     - 1
     - frame parity, inverted by every frame-start symbol
   * - ``constellation_current``
     - 2
     - constellation of the latest symbol pass
   * - ``constellation_previous``
     - 2
     - constellation of the frame before the latest frame start
   * - ``slip``
     - 3
     - slip pending for the next frame-start beat

After reset or a channel clear the banks return their clear words, the
default context: noise e = 12 and m = 0 (σ\ :sup:`2` = 1/8, 9 dB Es/N0), and
all hold fields zero (constellation QPSK).

SNR unit
--------

Power for gain control
~~~~~~~~~~~~~~~~~~~~~~

For every symbol pass with derotated symbol w = (I, Q), Q4.12, the unit sends
``power_measure_t`` at Y13 with
``power`` = min((I\ :sup:`2` + Q\ :sup:`2`) >> 14, 2\ :sup:`18` - 1) and the
pass's ``sample_count``, its configuration fields ``gain_freeze``,
``gain_target`` and ``gain_block_code``, and the ``frame_lock`` and
``frame_position`` of its frame flags. The two squarers I\ :sup:`2` and
Q\ :sup:`2` are the only multipliers of the unit, and the noise estimate
reuses their sum S = I\ :sup:`2` + Q\ :sup:`2`.

Frame constellation
~~~~~~~~~~~~~~~~~~~

The constellation of the pass (``output_pass_t.constellation``) and whether it
is known follow from ``configuration.constellation_mode``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Constellation
     - Known
   * - QPSK, 8PSK, 16-QAM, 64-QAM
     - the same
     - yes
   * - blind
     - ``frame.class_constellation``
     - ``frame.class_applied``
   * - the unused codes 5 to 7
     - QPSK
     - no

The classifier in the frame sync puts the frame's winner in
``class_constellation`` from the symbol at which the frame's verdict applies
(position 166) to the end of the frame. Before that symbol,
``class_constellation`` carries the previous frame's winner (QPSK before the
first winner). ``class_applied`` is set on every blind symbol under frame
lock outside the classification window (positions 36 to 165 of a classified
frame) once the channel has a known constellation (a winner, or one announced
before blind mode was set). A blind channel's payload therefore updates the
noise estimate only with a known constellation and never inside the window,
and the hold buffer demaps every payload symbol of a frame with the frame's
winner (see the beat constellation below), provided that the verdict applies
by frame position K + 36 = 179. A blind channel without frame lock has all-zero
flags and is demapped as QPSK.

Decision
~~~~~~~~

A symbol pass updates the noise estimate when ``frame.frame_lock`` is set
and either ``frame.pilot`` is set or the constellation is known and both
``frame.class_window`` and ``frame.coast`` are clear. ``coast`` is set with a
known constellation on the held payload of a blind frame (see the
constellation classifier chapter), which the estimate must not learn because
it carries no signal. Without frame
lock, nothing updates the estimate, because the pilot blocks cannot be told
from the payload. The decision point d = (s\ :sub:`I` L\ :sub:`I` c,
s\ :sub:`Q` L\ :sub:`Q` c) in Q4.12 consists of the signs s, the integer levels
L and the unit c below, with a = \|I\|, b = \|Q\| and s = -1 for a negative
coordinate, +1 otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Symbol
     - c
     - Levels and signs
   * - pilot
     - 2896
     - L\ :sub:`I` = L\ :sub:`Q` = 1, s\ :sub:`I` = -1 if ``pilot_label[0]``,
       s\ :sub:`Q` = -1 if ``pilot_label[1]``
   * - QPSK
     - 2896
     - L\ :sub:`I` = L\ :sub:`Q` = 1, signs of I and Q
   * - 16-QAM
     - 1295
     - per coordinate, L = 3 if the magnitude is at least 2591, else 1
   * - 64-QAM
     - 632
     - per coordinate, L = 1 for a magnitude of at most 1264, 3 for at most
       2528, 5 for at most 3792, else 7, so a magnitude exactly on a
       threshold takes the inner level
   * - 8PSK
     - 4096 or 2896
     - if 256·b < 106·a: c = 4096, L\ :sub:`I` = 1, L\ :sub:`Q` = 0; else if
       256·a < 106·b: c = 4096, L\ :sub:`I` = 0, L\ :sub:`Q` = 1; else
       c = 2896, L\ :sub:`I` = L\ :sub:`Q` = 1. Signs of I and Q.

Noise of one symbol
~~~~~~~~~~~~~~~~~~~

The squared error \|w - d\|\ :sup:`2` is formed exactly from the squarers'
sum, with products by the decision built from shifts and adds:

.. code-block:: text

   q   = s_I*L_I*I + s_Q*L_Q*Q
   P   = c*q
   D   = c^2 * (L_I^2 + L_Q^2)
   x   = S - 2*P + D                     # |w - d|^2 in units of 2^-24
   X   = min(4*x, 4095 * 2^15)           # units of 2^-26

Noise estimate
~~~~~~~~~~~~~~

The estimate is a floating-point word (e, m) with the value
σ\ :sup:`2` = V·2\ :sup:`-26`, V = (2048 + m)·2\ :sup:`e`, which spans
2\ :sup:`-15` to just under 2 in unit symbol energy. An updating pass of a
channel whose bank word is (e, m), or the default, computes

.. code-block:: text

   V  = (2048 + m) << e
   V1 = V + ((X - V + 64) >> 7)

and writes back the normalized V1. Let h be the position of the highest set
bit of V1. If V1 < 2048 the result is (0, 0). Otherwise e1 = h - 11 and
g = V1 for e1 = 0, g = ((V1 >> (e1 - 1)) + 1) >> 1 for e1 ≥ 1. If g = 4096,
e1 is raised by 1 and g = 2048. If e1 > 15, the result is (15, 2047),
otherwise (e1, g - 2048). The filter is a first-order average with a time
constant of 128 updates. A pass that does not update keeps (e, m). The 130
payload symbols of a blind channel's classification window do not update, so
its estimate settles about 10 % more slowly than with a forced constellation.

LLR scale
~~~~~~~~~

Every symbol and drain pass carries ``llr_scale`` from the estimate after its
own update (the stored or default one for a drain pass). With e and m of that
estimate, ``llr_scale[15:12]`` = e and ``llr_scale[11:0]`` = ROM[m >> 3], where

.. code-block:: text

   ROM[j] = floor(2^23 / (2048 + 8*j + 4) + 1/2),   j = 0 .. 255

The ROM values lie between 2050 and 4088. The scale stands for
1/σ\ :sup:`2` ≈ s = ROM·2\ :sup:`3-e`. ``rtl/jd_snr_scale_rom.sv`` is
generated by ``scripts/jd_snr_rom.py``. Idle passes carry ``llr_scale`` 0.

Output pass and status
~~~~~~~~~~~~~~~~~~~~~~

``snr_hold_pass_s24`` carries every valid pass 14 cycles after its input,
with ``valid``, ``drain``, ``strobe``, ``channel``, ``symbol_count``,
``symbol`` and ``frame`` of the input, ``phase_lock`` from
``detector_snr_phase_lock_s14`` (0 for a pass without a symbol), the
constellation and ``llr_scale``.
``snr_regs_status_s24`` is valid for every symbol pass, with the noise word
{0, e, m} (16 bits) and ``llr_scale`` after the pass.

Hold buffer
-----------

Storage
~~~~~~~

Each channel owns a ring of K + 1 = 144 slots (``HOLD_SLOTS``). Slots with an
even number are in bank 0 and odd ones in bank 1, and slot n of channel c is
at address 72·c + (n >> 1) of its bank. Both banks are one-port RAMs
(``jd_ram_1rw``) of 4,608 words of ``hold_entry_t`` (33 bits):

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``i``, ``q``
     - 14 each
     - symbol in Q3.11, clamp((I + 1) >> 1, -8192, 8191) from Q4.12
   * - ``frame_start``, ``pilot``, ``frame_lock``
     - 1 each
     - frame flags of the symbol
   * - ``phase_lock``
     - 1
     - phase lock of the symbol
   * - ``parity``
     - 1
     - frame parity of the symbol

The symbol keeps 14 bits because Q3.11 has a quantization error 70 dB below
the signal and a range of ±4, far outside the largest point, and the entry
then fits a 34-bit macro word.

Symbol and drain passes
~~~~~~~~~~~~~~~~~~~~~~~

Let (f, w, p, cur, prev, slip) be the channel's hold context. A symbol pass
with frame flags F and constellation k does the following:

1. If F.frame_start: p' = not p, prev' = cur, slip' = 0. Otherwise p' = p,
   prev' = prev, and slip' = F.slip if F.first_payload, else slip.
2. cur' = k.
3. Write the entry with parity p' into slot w.
4. If f = K, read slot (w + 1) mod 144 and keep f' = K. Otherwise read
   nothing and f' = f + 1.
5. w' = (w + 1) mod 144.

A drain pass reads slot (w - f) mod 144 and sets f' = f - 1 if f > 0, and
reads nothing otherwise. It changes no other field.

Slots w - f to w - 1 (mod 144) always hold the channel's symbols, oldest
first, so a symbol pass reads the oldest of K held symbols and a drain pass
the oldest of the ones that remain. K drain passes therefore empty the buffer
and emit its last K symbols in order. A symbol pass that finds f below K
after a drain writes without reading, so the symbols that a partial drain
left behind wait until K symbols are held again and then leave in order. No
symbol is lost or repeated. After
reset or a channel clear the buffer is empty and the first K symbol passes
emit nothing. The write slot and the read slot of a symbol pass differ by one,
and K + 1 is even, so they always lie in different banks. Both accesses take
place in the same cycle (Y27), so passes in consecutive cycles never meet on
a bank.

Beat constellation and slip
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read entry is demapped with QPSK if its ``pilot`` flag is set. Otherwise it
uses cur' if its parity equals p' and prev' if not (cur and prev for a drain
pass). The entry's parity differs from p' only for a symbol of the frame
before the latest frame start, which is how a frame's last 143 symbols keep
that frame's constellation after the next frame has begun. This relies on
frames being longer than K symbols, as they are.

For a blind channel the rule gives every payload symbol the winner of its
frame. The first payload symbol (position 36) is read by the symbol pass at
position 179, so from there on cur' is the frame's winner, provided that the
verdict has applied. The pilots read before it are demapped with QPSK. The
last symbol pass of the frame leaves the winner in cur, and the next
frame-start symbol moves it to prev, which serves the frame's last 143
symbols. A verdict that applies after position 179 leaves the payload symbols
read before it with the previous frame's winner.

The frame sync reports the slip of frame f on the first payload symbol of
frame f + 1. That symbol enters 36 symbols after the frame-start symbol of
frame f + 1, and the frame-start symbol leaves 107 symbols later, so the
read beat carries slip' (slip for a drain pass) in TUSER when the entry has
``frame_start`` set, and 0 otherwise. Clearing the slip at every frame start
keeps it from reaching a later frame when the first payload symbol never
comes.

Hold status
~~~~~~~~~~~

Every symbol or drain pass sends ``output_status_t`` at Y26 with its channel,
``constellation`` = cur' and ``hold_filled`` = (f' = K). A lost phase lock is
reported by the lock detector's own event, and a constellation change or an
ambiguity by the classifier's verdict, so the hold buffer raises no event.

Held pass
~~~~~~~~~

``hold_demapper_pass_s29`` carries every valid pass 5 cycles after its input
as ``held_pass_t``. ``beat_valid`` is set when the pass read an entry, and
then ``entry`` holds it, ``constellation`` and ``slip`` are the values above,
and ``llr_scale`` is that of the pass. Without a beat, every field but
``valid`` and ``channel`` is zero.

Demapper
--------

The LLR of label bit k is the max-log value

.. math::

   \mathrm{LLR}_k = s \cdot \Bigl(\min_{x: b_k = 1} |y - x|^2
   - \min_{x: b_k = 0} |y - x|^2\Bigr)

in units of 1/2 nat (one LSB of the output), with the symbol
y = (i, q)/2048 from the entry, the constellation points x of unit mean
energy and the scale s = ROM·2\ :sup:`3-e`·2 from ``llr_scale``. Positive
means bit 0 is more likely. The demapper computes this with two multipliers,
one on each coordinate, and everything else by shifts and adds. The result is
rounded to an integer and saturated to ±31.

Scale
~~~~~

With R = ``llr_scale[11:0]`` and e = ``llr_scale[15:12]``:

.. code-block:: text

   M   = (R * U) >> 13                   # at most 32704
   Z_I = i * M,  Z_Q = q * M              # the two multipliers
   A_I = |Z_I|,  A_Q = |Z_Q|,  B = 256*A  # per coordinate
   T   = M * W

.. list-table::
   :header-rows: 1

   * - Constellation
     - U
     - W
     - Level unit
   * - QPSK
     - 46336
     - 370728
     - 1/√2
   * - 8PSK
     - 65536
     - unused
     - 1
   * - 16-QAM
     - 20736
     - 165794
     - 1/√10
   * - 64-QAM
     - 10112
     - 80899
     - 1/√42

U approximates the level unit times 2\ :sup:`16` within 0.06 %, which
changes only the overall scale. W is the level unit times 2\ :sup:`19`,
rounded, and makes T one level in the units of B, so that the offsets of the
piecewise formulas cancel exactly against B.

QAM and QPSK
~~~~~~~~~~~~

Each coordinate gives its own bits from its magnitude j = \|i\| (or \|q\|)
and B of that coordinate. The function of each bit is written as a value v
in units of 2\ :sup:`-16-e` LSB, and round(v) = (v + 2\ :sup:`15+e`) >>
(16 + e).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Constellation
     - Bit
     - v
   * - QPSK
     - sign
     - B
   * - 16-QAM
     - sign
     - B if j < 1296, else 2B - 2T
   * -
     - magnitude
     - 2T - B
   * - 64-QAM
     - sign
     - B if j < 633, 2B - 2T if j < 1265, 3B - 6T if j < 1897, else 4B - 12T
   * -
     - outer
     - 6T - 2B if j < 633, 4T - B if j < 1897, else 10T - 2B
   * -
     - inner
     - 2T - B if j < 1265, else B - 6T

A magnitude, outer or inner LLR is clamp(round(v), -31, 31). A sign LLR is
clamp(round(v), -31, 31) negated when the coordinate is negative. The LLRs are
placed as follows, and the others are zero:

.. list-table::
   :header-rows: 1

   * - Constellation
     - LLR 0
     - LLR 1
     - LLR 2
     - LLR 3
     - LLR 4
     - LLR 5
   * - QPSK
     - sign I
     - sign Q
     - 0
     - 0
     - 0
     - 0
   * - 16-QAM
     - sign I
     - magnitude I
     - sign Q
     - magnitude Q
     - 0
     - 0
   * - 64-QAM
     - sign I
     - outer I
     - inner I
     - sign Q
     - outer Q
     - inner Q

Hard-decision bit k belongs to LLR k, and its unused upper bits are zero. The
hard decision of a coordinate sets the sign bit to 1 if the coordinate is
negative, the 16-QAM magnitude bit to 1 if j ≥ 1296, the 64-QAM outer bit to 1
if j ≥ 1265 and the inner bit to 1 if 633 ≤ j < 1897. The thresholds are the
decision boundaries 2, 4 and 6 level units in Q3.11 (1295.27, 632.03, 1264.05
and 1896.08), rounded up, so they are exact for integer symbols.

8PSK
~~~~

Point n lies at n·45 degrees and carries the label g(n) = n XOR (n >> 1).
With X = 256·Z\ :sub:`I` and Y = 256·Z\ :sub:`Q`:

.. code-block:: text

   C1 = ((Z_I + Z_Q) * 46341) >> 8       # 256 (Z_I + Z_Q)/sqrt 2
   C3 = ((Z_Q - Z_I) * 46341) >> 8
   P  = (X, C1, Y, C3, -X, -C1, -Y, -C3) # P[n], projection on point n
   v_k = max{P[n] : bit k of g(n) = 0} - max{P[n] : bit k of g(n) = 1}
   LLR_k = clamp((v_k + 2^(16+e)) >> (17+e), -31, 31)      k = 0, 1, 2

The hard decision bit k is 1 when v\ :sub:`k` < 0, which is the label of the
point with the largest projection. LLRs 3 to 5 are zero.

Beat
~~~~

A held pass with ``beat_valid`` gives ``beat_valid`` = 1 and this beat:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - TDATA [6k+5:6k]
     - LLR k
   * - TDATA [41:36]
     - hard decision, unused upper bits 0
   * - TDATA [47:42]
     - 0
   * - TUSER [0], [1]
     - ``frame_start``, ``pilot`` of the entry
   * - TUSER [3:2]
     - the constellation used (QPSK for a pilot)
   * - TUSER [4], [5]
     - ``phase_lock``, ``frame_lock`` of the entry
   * - TUSER [8:6]
     - slip, nonzero only on a frame-start beat
   * - TDEST
     - channel

Every valid pass leaves as ``egress_entry_t`` with ``retire`` = 1 and its
channel in ``beat.tdest``. A pass without a beat has ``beat_valid`` = 0 and
zero TDATA and TUSER. Invalid cycles give an all-zero entry.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Y10
     - magnitudes, 3, 5 and 7 times I and Q
   * - Y11
     - the two squarers, QAM level compares, 106·a and 106·b
   * - Y12
     - S, 8PSK compares, decision
   * - Y13
     - power out, signed level products, D terms
   * - Y14
     - q and D, phase lock taken
   * - Y15, Y16
     - P = c·q
   * - Y17
     - x, SNR bank read
   * - Y18
     - X, V
   * - Y19, Y20
     - V1
   * - Y21
     - highest bit of V1
   * - Y22
     - normalization, SNR bank write
   * - Y23
     - ROM
   * - Y24
     - output pass and SNR status out, hold bank read, Q3.11 rounding
   * - Y25
     - new hold context, slots
   * - Y26
     - hold bank write, status out, addresses
   * - Y27
     - both hold RAM accesses
   * - Y28
     - read data, bank select
   * - Y29
     - held pass in, magnitudes, region compares, QAM hard bits, M partial
       sums
   * - Y30
     - M
   * - Y31
     - the two products \|i\|·M and \|q\|·M, T partial sums
   * - Y32
     - T, signed Z for 8PSK, sum and difference
   * - Y33
     - multiples of B and T, partial products of C1 and C3
   * - Y34
     - QAM operands, C1, C3 and the projections
   * - Y35
     - QAM values v, 8PSK maxima of pairs
   * - Y36
     - 8PSK maxima
   * - Y37
     - low 20 bits of the 8PSK values v and their borrow
   * - Y38
     - high 21 bits of the 8PSK values v
   * - Y39
     - shift by 15 + e or 16 + e
   * - Y40
     - rounding, saturation, sign
   * - Y41
     - beat
   * - Y42
     - ``demapper_egress_entry``

The SNR bank is read at Y17 and written at Y22, five cycles later, and the
hold bank is read at Y24 and written at Y26, inside the window that the
context store allows at the four-cycle spacing.

Output latency
--------------

The egress (ingress, scheduler and egress chapter) registers the entry of
Y42 at Y43 and writes its beat into the FIFO RAM at the end of that cycle.
The RAM is read at Y44 at the earliest, the word is written into the output
register at the end of Y45, and the beat is valid on the port from Y46. This is the earliest
output latency: four cycles after the entry, and 64 cycles after the issue
cycle of the pass that releases the beat.

The FIFO is read whenever the output register has room for the word, so the
oldest beat in the egress is valid on the port at the latest four cycles after
its entry, whatever TREADY does. A beat therefore becomes valid exactly in the
fourth cycle after its entry or in the cycle after the handshake of the beat
ahead of it, whichever comes later. For a sink that holds TREADY high this
gives the following figures, counted from the entry at Y42, where n is the
number of beats waiting in the egress when the entry arrives:

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - TREADY
     - Earliest
     - Latest
   * - high in every cycle since the egress last held no beat
     - 4
     - 4
   * - high from the entry on
     - 4
     - the larger of 4 and n + 3, at most 130

A sink that is always ready therefore sees every beat four cycles after its
entry, at up to one beat per cycle. After a stall, the beats that waited
leave one per cycle. The credits keep n at or below 127, because the entry's
own pass holds one of the 128.

Multipliers
-----------

The SNR unit has two 16x16 squarers and the demapper two unsigned multipliers
of a 14-bit coordinate magnitude by the 15-bit scale M, whose products are
A\ :sub:`I` and A\ :sub:`Q`. The signed Z of the 8PSK projections is A with
the coordinate's sign. The products by c, U, W, 106
and 46341 and by the levels are sums of shifted copies.

Checks
------

A checker module is bound to each unit and asserts the rules below in
simulation.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Checker
     - Assertion
     - Rule
   * - ``jd_snr_checker``
     - ``output_aligned``
     - every valid pass leaves 14 cycles later with its channel, drain,
       strobe and symbol
   * -
     - ``power_on_symbol``
     - power (Y13) and status (Y24) come exactly for symbol passes
   * -
     - ``write_after_read``
     - every SNR bank write follows a read of the same channel by 5 cycles
   * -
     - ``error_positive``
     - the squared error x is never negative
   * -
     - ``blind_constellation``
     - a blind pass leaves with ``class_constellation`` of its flags as its
       constellation
   * -
     - ``scale_in_table``
     - the status scale mantissa lies between 2050 and 4088
   * - ``jd_hold_buffer_checker``
     - ``output_aligned``
     - every valid pass leaves 5 cycles later with its channel
   * -
     - ``fill_in_range``
     - the fill count and the write slot never exceed K
   * -
     - ``banks_apart``
     - the write and the read of one pass go to different banks, and the
       two banks are never both written in one cycle
   * -
     - ``beat_from_read``
     - a held pass has a beat exactly when its pass read a slot
   * -
     - ``status_on_access``
     - the status comes exactly for symbol and drain passes
   * - ``jd_demapper_checker``
     - ``entry_aligned``
     - every held pass retires 13 cycles later with its beat flag and
       channel
   * -
     - ``beat_fields_legal``
     - no LLR is -32, unused LLRs, hard-decision bits and TDATA [47:42] are
       zero, and only a frame-start beat carries a slip
   * -
     - ``idle_entry_zero``
     - an entry without a beat has zero TDATA and TUSER

Unit test
---------

The testbench in ``dv/unit/output`` runs the three units in a chain and
keeps its own model of this chapter: the noise estimate and the scale
bit-exact, the hold buffer as one queue per channel, and real-valued max-log
over the ideal constellation points with the scale of the emitting pass. It
checks every output of every pass, cycle by cycle. The LLR, delay, clear and
drain cases drive the hold buffer directly with random scales, and the noise
case drives the SNR unit at Y10. The test frames are 300 symbols long, which
the units cannot tell from 1,476 because only the frame flags reach them.
The testbench sends nothing in the ``NUM_CHANNELS`` cycles of the banks'
sweep after each reset, and it clears a channel as the ingress does, with no
pass of it in flight, no pass in the clear's cycle and at least
``CLEAR_SPAN`` + 1 cycles between clears.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Check
   * - LLR per constellation
     - four channels with random constellations, changed at random
       positions of each new frame, random symbols near the points and
       uniform over ±1.6, scales with every exponent. Every used LLR is within
       one LSB of the rounded max-log value, unused LLRs are zero, and the hard
       decision is the nearest point unless the two nearest points are closer
       than 10\ :sup:`-4` in squared distance.
   * - saturation
     - an LLR whose max-log value exceeds 32.5 in magnitude is exactly ±31
   * - delay
     - the four channels in consecutive cycles at full rate with idle passes
       mixed in, every beat carrying the symbol, flags and parity sent K
       symbol passes earlier on its channel
   * - fill and clear
     - no beat for the first K symbol passes after reset and after a channel
       clear, with the clear sent once on an idle pipeline and once in the
       cleared channel's own slot between passes of the other three channels
   * - drain
     - K + 5 drain passes emit exactly K beats, the last K symbols in order,
       and a partial drain of 50 passes followed by more symbols loses and
       repeats nothing
   * - slip
     - random slips on the first payload symbol appear on the frame-start
       beat of the same frame only, also when frame lock drops between the
       frame start and the first payload symbol
   * - noise
     - after 3,000 symbols, the mean estimate over the last 1,024 lies within
       0.5 dB of the set noise power for QPSK at 12 dB, 8PSK at 18 dB,
       16-QAM at 22 dB and 64-QAM at 28 dB Es/N0, and for a blind 16-QAM
       channel at 22 dB whose verdict applies at a random position of each
       frame. An unlocked channel (no update) is checked bit-exact but not
       against the set power, and so is a second blind channel whose every
       other frame is held, with ``coast`` set from its verdict on, which
       must leave the estimate unchanged over the held payload. The QPSK
       channel is cleared after 1,000 symbols, once its last pass has
       written both banks, and restarts from the default noise estimate.
   * - blind frames
     - four blind channels for six frames from Y10, each frame with a random
       winner whose verdict applies at a random position from 36 to 179
       (179 on one channel). Every beat must carry in TUSER the constellation
       that its frame was sent with (QPSK for a pilot), independently of the
       chapter's model, and every output must also match the model.
   * - thresholds
     - coordinates on and next to every decision threshold of the SNR unit
       and the demapper, checked bit-exact against this chapter
   * - reset
     - reset with passes in flight on channels 60 to 63, then a pass of
       channel 63 (the last row swept) in the first cycle after the banks'
       sweep, followed by K more symbols per channel
   * - status and power
     - power, SNR status and hold status bit-exact with their latencies, and
       every LLR and hard decision bit-exact against the integer formulas of
       this chapter
