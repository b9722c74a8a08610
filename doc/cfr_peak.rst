CFR peak detection
==================

Each CFR stage finds its peaks with one peak detector (``sdf_cfr_peak_detect``).
The detector interpolates the stage's composite ``x`` by four, finds the local
maxima of the squared magnitude above the stage threshold, merges peaks that
lie within one pulse length of each other, and computes for every remaining
peak the excess ``alpha`` that the stage must cancel and its split between
the two operator groups. The split follows each group's share of the raw
composite, the composite before any CFR stage, so that each group's
cancellation over all stages follows its part of the original peak. At
most one peak record leaves the detector per clock, and every record leaves
a fixed number of clocks after its sample entered.

All arithmetic below is on integers. ``>>`` is an arithmetic shift right,
which rounds toward minus infinity, and ``floor`` is the integer part toward
minus infinity. No result saturates, because every value is shown to fit its
width.

Ports
-----

.. list-table:: Ports of ``sdf_cfr_peak_detect``
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``clear``
     - in
     - Soft reset of the branch, see `Reset and clear`_.
   * - ``x``
     - in
     - ``iq2_t``, the stage's composite, two samples per clock. Element 0
       is the earlier sample.
   * - ``x0``
     - in
     - ``iq2_t``, the part of ``x`` that belongs to operator group 0.
   * - ``raw_x``, ``raw_x0``
     - in
     - ``iq2_t``, the raw composite and its group-0 part of the same
       samples as ``x``. Stage 0 connects ``x`` and ``x0`` here.
   * - ``threshold``
     - in
     - Threshold ``T``, an unsigned magnitude in sample LSBs.
   * - ``pulse_len``
     - in
     - Main-lobe width of the cancellation pulse in samples.
   * - ``peak``
     - out
     - ``peak_t``, one peak record per clock, see `Peak record`_.

Sample ``n`` of the input is slot ``n mod 2`` of clock ``floor(n / 2)``.
Below, ``x[n]``, ``x0[n]``, ``r[n]`` and ``r0[n]`` are the complex samples
of ``x``, ``x0``, ``raw_x`` and ``raw_x0``, with 16-bit signed I and Q
parts.

Interpolation
-------------

The detector works on a grid of four points per input sample. Point ``m =
4 n + k`` (``k`` from 0 to 3) lies at time ``n + k / 4`` and has the complex
value ``u(m)``. Points on input samples are the samples themselves, and the
others come from a fixed 8-tap polyphase filter, with I and Q computed
separately::

   u(4 n)     = x[n]
   u(4 n + k) = (sum over j from -3 to 4 of c_k(j) * x[n + j] + 256) >> 9,  k = 1, 2, 3

.. list-table:: Interpolation coefficients ``c_k(j)``
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 10 10

   * - Phase
     - ``j = -3``
     - ``-2``
     - ``-1``
     - ``0``
     - ``1``
     - ``2``
     - ``3``
     - ``4``
   * - ``k = 1``
     - -7
     - 25
     - -72
     - 452
     - 151
     - -52
     - 21
     - -6
   * - ``k = 2``
     - -9
     - 32
     - -85
     - 318
     - 318
     - -85
     - 32
     - -9
   * - ``k = 3``
     - -6
     - 21
     - -52
     - 151
     - 452
     - -72
     - 25
     - -7

Every phase sums to 512, so the filter has unity gain at DC. It is a
least-squares design for frequencies up to 0.35 of the sample rate, where
each phase is within 2.6% of an ideal fractional delay. The sum of the magnitudes
of a phase is at most 888, so ``|u|`` is at most 56,832 per component and
fits in 17 signed bits.

Local maxima
------------

The squared magnitude of a point is ``P(m) = u_i(m)**2 + u_q(m)**2``, exact
in 34 unsigned bits. Point ``m`` is a *qualifying maximum* when

* ``P(m) > P(m - 1)`` and ``P(m) >= P(m + 1)``, and
* ``P(m) > T**2``, which is the same as ``|u(m)| > T``.

The grid runs on across clock boundaries without exception. On a plateau of
equal points only the first one can qualify.

Every point belongs to the input sample nearest to it. A point halfway
between two samples belongs to the later one, so sample ``n`` owns the points
``4 n - 2``, ``4 n - 1``, ``4 n`` and ``4 n + 1``. Among the qualifying
maxima that sample ``n`` owns, the one with the largest ``P`` is the
sample's *candidate*, and the earliest one on a tie. ``M(n)`` is its ``P``
and ``p(n)`` its interpolated value ``u``. A sample without a qualifying
maximum has no candidate, and ``M(n) = 0``.

Merging
-------

Peaks closer than one pulse length are merged by non-maximum suppression
over a fixed window. With ``L`` the effective pulse length (see `Settings`_),
the candidate of sample ``n`` becomes a peak when, for every distance ``d``
from 1 to ``L``,

* ``M(n) > M(n - d)`` and
* ``M(n) >= M(n + d)``.

Within ``L`` samples the larger candidate therefore wins, and of two equal
candidates the earlier one wins. Peaks exactly ``L`` samples apart are also
merged. Each candidate is judged only against the candidates themselves, not
against the outcome of their own comparisons, so a chain of growing peaks
cannot extend the window. Any two peaks are more than ``L`` samples apart,
and because ``L`` is at least 2, at most one peak falls on any clock.

Excess
------

The excess of a peak with interpolated value ``p`` and power ``P = M(n)`` is
``alpha = p * (1 - T / |p|)``. The detector computes ``1 / |p|`` with a
reciprocal square root of ``P`` by table and two Newton-Raphson steps, and
no divider. The steps are exactly:

1. Normalize. ``z`` is the number of leading zeros of ``P`` as a 34-bit
   number, ``e = floor(z / 2)`` and ``N = P * 4**e``, so ``2**32 <= N <
   2**34``.
2. Seed. ``i = N >> 28`` (16 to 63), ``m = N >> 14`` and ``y = S(i)``, where
   ``S(i)`` is the integer nearest to ``sqrt(2**41 / (2 i + 1))``. ``S(16)``
   is 258,142 and ``S(63)`` is 131,587.
3. Refine twice. Each step computes, in this order::

      a = (y * y) >> 18
      b = (m * a) >> 18
      c = (3 * 2**18 - b) mod 2**20
      y = ((y * c) >> 19) mod 2**19

4. Scale. ``t = (T * y) >> (16 - e)`` and ``g = 2**18 - min(t, 2**18)``.
   ``t`` approximates ``2**18 * T / |p|`` and ``g`` approximates
   ``2**18 * (1 - T / |p|)``.
5. Apply, to I and Q separately, ``alpha = (p * g + 2**17) >> 18``.

After the second step ``y`` is within 2 LSBs of ``2**(34 - e) / sqrt(P)``,
and ``b`` stays between ``0.96 * 2**18`` and ``1.04 * 2**18`` in both steps,
for every value of ``m``, so the ``mod`` operations never change a value.
Because ``P > T**2 >= 1``,
``e`` is at most 16. ``|alpha|`` is never larger than ``|p|``.

A peak whose ``alpha`` is zero in both I and Q produces no record. This
happens when ``|p|`` exceeds ``T`` by less than about half an LSB.

Group split
-----------

The excess is split by the in-phase contributions of the two groups to the
raw composite at the peak's sample ``n`` (samples, not interpolated
values)::

   D = r_i[n]**2 + r_q[n]**2
   S = r0_i[n] * r_i[n] + r0_q[n] * r_q[n]

The share of group 0, ``s0``, is an unsigned value with 18 fraction bits. It
is 0 when ``S <= 0`` (this includes ``r[n] = 0``), ``2**18`` when ``S >= D``
and ``S > 0``, and ``floor(S * 2**18 / D)`` otherwise. The detector forms
the quotient by restoring division, two bits per clock.

The earlier stages have already cancelled ``K = r[n] - x[n]`` at the
sample, ``K0 = r0[n] - x0[n]`` of it in group 0. Group 0 should carry
``s0`` of the whole cancellation ``alpha + K``, less what it has already
done. For I and Q separately::

   a0 = (((alpha + K) * s0 + 2**17) >> 18) - K0

Each part is then clipped to lie between zero and the excess, for I and Q
separately::

   alpha_0 = min(max(a0, 0), alpha)   when alpha >= 0
   alpha_0 = max(min(a0, 0), alpha)   when alpha < 0
   alpha_1 = alpha - alpha_0

so neither group cancels more than the excess or less than nothing, even
where the earlier stages refused one group's part. In stage 0, ``K`` and
``K0`` are zero, and the clip never changes ``a0``.

The owner is taken from the larger component of ``alpha``, I when
``|alpha_i| >= |alpha_q|`` and Q otherwise. With ``a`` and ``a0`` that
component of ``alpha`` and of the unclipped part, group 0 owns the peak when
``2 * a0 >= a`` for ``a > 0``, or ``2 * a0 <= a`` for ``a < 0``, and group 1
owns it otherwise. The owner's part is therefore at least half of the
excess in that component and never zero, because ``a`` is not zero.

For example, take ``r[n] = (1000, 0)`` split equally between the groups
(``r0[n] = (500, 0)``, ``s0 = 2**17``). Stage 0 refused group 0 and group 1
cancelled 150 of its part, so stage 1 sees ``x[n] = (850, 0)``, ``K = (150,
0)`` and ``K0 = (0, 0)``. With an excess of ``alpha = (120, 0)``, ``a0 =
135`` is clipped to 120. Group 0 gets ``alpha_0 = (120, 0)`` and owns the
peak, and group 1 gets nothing. Group 1 is not charged for the residual
that the refusal of group 0 left in stage 0.

``K`` and ``a0`` use the widths below, so nothing overflows.

.. list-table:: Split widths
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Width
   * - ``K``, ``K0``
     - 17-bit signed
   * - ``alpha + K``
     - 19-bit signed
   * - ``(alpha + K) * s0``
     - 38-bit signed
   * - ``a0``
     - 20-bit signed
   * - ``alpha_0``, ``alpha_1``
     - 18-bit signed, between 0 and ``alpha``

Peak record
-----------

.. list-table:: Fields of ``peak_t``
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``valid``
     - The record holds a peak.
   * - ``slot``
     - Slot of the peak sample ``n`` in its input clock.
   * - ``owner``
     - Group that owns the peak.
   * - ``alpha[0]``, ``alpha[1]``
     - ``alpha_0`` and ``alpha_1``, signed 18-bit I and Q in sample LSBs
       (``CANCEL_W`` bits, no fraction bits).

The record of a peak whose sample entered in clock ``t`` leaves in clock
``t + PEAK_LATENCY``, with ``PEAK_LATENCY = 38`` (``sdf_cfr_pkg``). The
latency does not depend on the threshold, the pulse length or the signal.
All fields are zero when ``valid`` is low.

Settings
--------

``threshold`` and ``pulse_len`` are registered once at the input. A
threshold of 0 or of 65,535 (the reset value of the register, see
*Interface specification*) turns the detector off, and no record leaves.
Every other value is used as ``T``.

.. list-table:: Effective pulse length ``L``
   :header-rows: 1
   :widths: 30 70

   * - ``pulse_len``
     - ``L``
   * - 0 to 2
     - 2
   * - 3 to 16
     - ``pulse_len``
   * - 17 to 31
     - 16

Each peak is qualified and sized with one threshold. The peaks of the
samples that entered in clock ``t`` use the value of ``threshold`` in clock
``t + 7``, which travels with them to the excess computation. You can
therefore change the threshold in mid-stream, and the new value applies to
the samples that entered from 7 clocks before the change onwards. A change
to 0 or 65,535 turns the detector off for the same samples.

``pulse_len`` is used at several points of the pipeline, so a record that
leaves within ``PEAK_LATENCY`` clocks of a change of ``pulse_len`` can be
computed partly with the old and partly with the new value. To avoid this,
change ``pulse_len`` together with a clear, or while no peak is above the
threshold.

Reset and clear
---------------

``clear`` resets the detector's control state and flushes its pipeline with
zeros. When ``clear`` is asserted in clock ``c`` and not in the following
``PEAK_LATENCY`` clocks:

* the inputs of clocks ``c`` to ``c + PEAK_LATENCY`` are replaced by zeros
  (``raw_x`` and ``raw_x0`` as well as ``x`` and ``x0``),
  so the first input used again is that of clock ``c + PEAK_LATENCY + 1``,
* no record leaves in clocks ``c + 1`` to ``c + PEAK_LATENCY``, and
* a record that leaves in clock ``c`` itself is unaffected.

Every later record is computed as if the zeroed inputs had been zero
samples. A clear in any of the following clocks restarts the flush.

No record leaves while ``rst_n`` is low, and a clock whose closing edge
finds ``rst_n`` low counts as a clock with ``clear`` asserted. After reset
the first input used is therefore that of the clock ``PEAK_LATENCY + 1``
clocks after the last such clock. Datapath registers are not reset, and
nothing that leaves the detector depends on their contents from before the
flush.

Implementation
--------------

The detector is built from the following modules, all free-running with no
backpressure.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 12 60

   * - Module
     - Clocks
     - Function
   * - ``sdf_cfr_peak_detect``
     - 1
     - Input gate, settings, flush counter.
   * - ``sdf_cfr_interp``
     - 5
     - Interpolator. Each coefficient is a sum of at most four powers of
       two (shift and add), and each tap sum is split into two stages of
       two adder levels.
   * - ``sdf_cfr_peak_local``
     - 5
     - Squares, local maxima and the candidate of each sample.
   * - ``sdf_cfr_nms``
     - 10
     - Merge. Every new sample is compared once with the 16 samples before
       it, and the comparisons are kept until the window of the sample
       under decision is complete.
   * - ``sdf_cfr_excess``
     - 17
     - Excess and split, using ``sdf_rsqrt`` (11 clocks) and
       ``sdf_fraction`` (9 clocks). ``K`` is added to the excess as it is
       rounded, and ``K0`` is subtracted as ``a0`` is rounded, so the split
       keeps its two clocks.

``sdf_rsqrt`` and ``sdf_fraction`` are generic and can be reused. With its
default parameters, ``sdf_rsqrt`` implements steps 1 to 3 of `Excess`_ for
any even input width of at least 20 bits, and returns ``y`` and ``e``.
``sdf_fraction`` returns ``floor(num * 2**Q / den)`` for ``num < den``.

Verification
------------

The unit tests in ``dv/tests/cfr_peak`` drive ``sdf_cfr_peak_detect``
through a wrapper and compare every clock of its output with a Python
computation written from this document. Run them with
``make test TEST_ARGS=dv/tests/cfr_peak`` or with
``PYTHONPATH=dv python3 -m pytest -q dv/tests/cfr_peak``.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and check
   * - ``random_composite``
     - Two-group multitone composites at four thresholds and pulse lengths,
       bit-true in position, slot, owner and both parts.
   * - ``isolated_peaks``
     - Eight separated peaks at quarter-sample offsets in both slots, for
       every pulse length from 2 to 16 and for 0, 1, 17 and 31. Also checks
       the nearest-sample rule, the latency and the owner directly.
   * - ``close_peaks_merged``
     - Pairs of peaks 1 to 20 samples apart, larger first, larger second
       and equal, at pulse lengths 2, 5, 11 and 16. Also checks directly
       that pairs within ``L`` give one record at the expected sample.
   * - ``threshold_around_peak``
     - One peak on a sample and one between samples against thresholds just
       below, at and above their magnitudes, and thresholds 0 and 65,535.
       The case where ``|p|`` exceeds ``T`` by less than half an LSB is
       among them.
   * - ``dense_peaks``
     - A peak candidate on nearly every sample at pulse lengths 2, 3 and 16,
       with shares below 0 and above 1.
   * - ``ties_and_plateaus``
     - Random signals of a few LSBs, where equal powers are common, at pulse
       lengths 2, 5 and 16, and flat pulses of 1 to 12 samples in both
       slots.
   * - ``threshold_change_mid_stream``
     - Threshold changes swept from 0 to 39 clocks after isolated peaks,
       between two levels below the peak, to and from a level above it, and
       to and from 0, then a composite whose threshold changes every 1 to
       30 clocks. Also checks directly that a peak is kept or removed by a
       rise above it according to the clock of the change.
   * - ``clear_mid_stream``
     - Clears of one and five clocks in a composite stream.
   * - ``reset_mid_stream``
     - ``rst_n`` low for three clocks in a composite stream.
   * - ``raw_split``
     - Isolated peaks whose raw composite and group-0 part differ from the
       detector input (``test_cfr_peak_raw.py``), with shares of zero and
       one, clips at zero and at the excess, rounding ties, ``K`` and
       ``K0`` of both signs and excesses of one LSB owned by either group.

Every test also checks that a clock without a record shows all fields zero.
