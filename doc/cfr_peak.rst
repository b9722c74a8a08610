CFR peak detection
==================

Each CFR stage finds its peaks with one peak detector
(``sdf_cfr_peak_detect``). The detector interpolates the stage's composite
``x`` by four, finds the local maxima of the squared magnitude above the
stage threshold, merges peaks within one pulse length of each other, and
computes for every remaining peak the excess ``alpha`` that the stage must
cancel and its split between the two operator groups. The split follows
each group's share of the raw composite, the composite before any CFR stage.
At most one peak record leaves per clock, a fixed number of clocks after its
sample entered.

All arithmetic is on integers. ``>>`` is an arithmetic shift right and
``floor`` rounds toward minus infinity. No result saturates, because every
value fits its width.

Ports
-----

.. list-table:: Ports of ``sdf_cfr_peak_detect``
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``clear``
     - in
     - Soft reset of the branch, see `Reset and clear`_.
   * - ``x``, ``x0``
     - in
     - ``iq2_t``, the stage's composite and its group-0 part, two samples
       per clock. Element 0 is the earlier sample.
   * - ``raw_x``, ``raw_x0``
     - in
     - ``iq2_t``, the raw composite and its group-0 part of the same
       samples. Stage 0 connects ``x`` and ``x0`` here.
   * - ``threshold``
     - in
     - Threshold ``T``, an unsigned magnitude in sample LSBs.
   * - ``pulse_len``
     - in
     - Main-lobe width of the cancellation pulse in samples.
   * - ``peak``
     - out
     - ``peak_t``, one record per clock, see `Peak record`_.

Sample ``n`` of the input is slot ``n mod 2`` of clock ``floor(n / 2)``.
Below, ``x[n]``, ``x0[n]``, ``r[n]`` and ``r0[n]`` are the complex samples of
``x``, ``x0``, ``raw_x`` and ``raw_x0``.

Interpolation
-------------

Point ``m = 4 n + k`` (``k`` from 0 to 3) lies at time ``n + k / 4``. For I
and Q separately::

   u(4 n)     = x[n]
   u(4 n + k) = (sum over j from -3 to 4 of c_k(j) * x[n + j] + 256) >> 9,  k = 1, 2, 3

.. list-table:: Interpolation coefficients ``c_k(j)``
   :header-rows: 1

   * - ``j``
     - -3
     - -2
     - -1
     - 0
     - 1
     - 2
     - 3
     - 4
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

Every phase sums to 512, and each is within 2.6% of an ideal fractional
delay up to 0.35 of the sample rate. ``u`` fits in 17 signed bits.

Local maxima and merging
------------------------

With ``P(m) = u_i(m)**2 + u_q(m)**2``, point ``m`` is a qualifying maximum
when ``P(m) > P(m - 1)``, ``P(m) >= P(m + 1)`` and ``P(m) > T**2``. On a
plateau only the first point can qualify. Sample ``n`` owns the points
``4 n - 2`` to ``4 n + 1``, and its candidate is the qualifying maximum it
owns with the largest ``P``, the earliest on a tie. ``M(n)`` is that ``P``
(0 without a candidate) and ``p(n)`` its value ``u``.

With ``L`` the effective pulse length (see `Settings`_), the candidate of
sample ``n`` becomes a peak when ``M(n) > M(n - d)`` and ``M(n) >= M(n + d)``
for every ``d`` from 1 to ``L``. Each candidate is judged against the
candidates only, so a chain of growing peaks cannot extend the window. Any
two peaks are more than ``L`` samples apart, and at most one falls on a
clock.

Excess
------

The excess of a peak ``p`` with power ``P = M(n)`` is
``alpha = p * (1 - T / |p|)``. The detector forms ``1 / |p|`` by a
reciprocal square root, with a seed table and two Newton-Raphson steps:

1. Normalize. ``z`` is the number of leading zeros of ``P`` as a 34-bit
   number, ``e = floor(z / 2)`` and ``N = P * 4**e``.
2. Seed. ``i = N >> 28`` (16 to 63), ``m = N >> 14`` and ``y = S(i)``, the
   integer nearest to ``sqrt(2**41 / (2 i + 1))``.
3. Refine twice, in this order::

      a = (y * y) >> 18
      b = (m * a) >> 18
      c = (3 * 2**18 - b) mod 2**20
      y = ((y * c) >> 19) mod 2**19

4. Scale. ``t = (T * y) >> (16 - e)`` and ``g = 2**18 - min(t, 2**18)``.
5. Apply, to I and Q separately, ``alpha = (p * g + 2**17) >> 18``.

``b`` stays between 0.96 and 1.04 times 2\ :sup:`18` in both steps, so the
``mod`` operations never change a value. A peak whose ``alpha`` is zero in
I and Q produces no record.

Group split
-----------

The share of group 0 comes from the raw composite at the peak sample::

   D = r_i[n]**2 + r_q[n]**2
   S = r0_i[n] * r_i[n] + r0_q[n] * r_q[n]

``s0`` has 18 fraction bits. It is 0 when ``S <= 0``, ``2**18`` when
``S >= D`` and ``S > 0``, and ``floor(S * 2**18 / D)`` otherwise. The earlier
stages have already cancelled ``K = r[n] - x[n]``, of which
``K0 = r0[n] - x0[n]`` in group 0. For I and Q separately::

   a0      = (((alpha + K) * s0 + 2**17) >> 18) - K0
   alpha_0 = min(max(a0, 0), alpha)   when alpha >= 0
   alpha_0 = max(min(a0, 0), alpha)   when alpha < 0
   alpha_1 = alpha - alpha_0

Neither group therefore cancels more than the excess or less than nothing.
In stage 0, ``K`` and ``K0`` are zero. For example, ``r[n] = (1000, 0)``
split equally (``r0[n] = (500, 0)``, ``s0 = 2**17``), with stage 0 having
refused group 0 and cancelled 150 in group 1, gives stage 1
``x[n] = (850, 0)``, ``K = (150, 0)`` and ``K0 = (0, 0)``. An excess
``alpha = (120, 0)`` then gives ``a0 = 135``, clipped to 120, so group 0
takes the whole excess and group 1 is not charged for group 0's residual.

The owner is taken from the larger component ``a`` of ``alpha`` (I on a
tie), with ``a0`` the same component of the unclipped part. Group 0 owns the
peak when ``2 * a0 >= a`` for ``a > 0`` or ``2 * a0 <= a`` for ``a < 0``, and
group 1 otherwise.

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
     - Slot of the peak sample in its input clock.
   * - ``owner``
     - Group that owns the peak.
   * - ``alpha[0]``, ``alpha[1]``
     - ``alpha_0`` and ``alpha_1``, signed 18-bit I and Q in sample LSBs
       (``CANCEL_W``).

The record of a peak whose sample entered in clock ``t`` leaves in clock
``t + PEAK_LATENCY``, with ``PEAK_LATENCY = 38``, whatever the settings and
the signal. Every field is zero when ``valid`` is low.

Settings
--------

``threshold`` and ``pulse_len`` are registered at the input. A threshold of
0 or 65,535 (the reset value) turns the detector off. The samples that
entered in clock ``t`` use the threshold of clock ``t + 7``, which travels
with them, so you can change the threshold in mid-stream.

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

``pulse_len`` is used at several points of the pipeline, so a record that
leaves within ``PEAK_LATENCY`` clocks of a change can mix the old and the
new value. Change it together with a clear, or while no peak is above the
threshold.

Reset and clear
---------------

When ``clear`` is asserted in clock ``c`` and not in the following
``PEAK_LATENCY`` clocks, the inputs of clocks ``c`` to
``c + PEAK_LATENCY`` (``raw_x`` and ``raw_x0`` included) are replaced by
zeros, no record leaves in clocks ``c + 1`` to ``c + PEAK_LATENCY``, and a
record that leaves in clock ``c`` is unaffected. A clear in any of those
clocks restarts the flush. A clock whose closing edge finds ``rst_n`` low
counts as a clock with ``clear``. The datapath registers are not reset.

Implementation
--------------

The detector is a free-running pipeline of ``sdf_cfr_interp`` (5 clocks,
shift-and-add taps), ``sdf_cfr_peak_local`` (5), ``sdf_cfr_nms`` (10) and
``sdf_cfr_excess`` (17), behind one input register. ``sdf_cfr_excess`` uses
the generic ``sdf_rsqrt`` (steps 1 to 3 of `Excess`_) and ``sdf_fraction``
(``floor(num * 2**Q / den)`` for ``num < den``).

The unit tests in ``dv/tests/cfr_peak`` compare every clock of the output
with the reference model, on composites and isolated, close, dense and
equal peaks at every pulse length, thresholds around each peak and changed
in mid-stream, clears, resets and raw composites that differ from the
detector input. Run them with ``make test TEST_ARGS=dv/tests/cfr_peak``.
