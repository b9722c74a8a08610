Carrier combiner
================

The carrier combiner is the first unit of every branch. It accepts up to four
carriers at 122.88 Msps on AXI4-Stream, scales each one by its gain,
interpolates it by six to 737.28 Msps, shifts it to its frequency offset and
sums the carriers into the composite ``x`` for the CFR stages. It also forms
the group-0 composite ``x0``, passes on the phase word and energy of every
carrier, meters the power of every carrier and of both groups, and removes a
group whose power exceeds its limit.

Every carrier runs in its own channel (``sdf_carrier``):

.. code-block:: text

   AXIS -> gain -> half-band 2x -> polyphase 3x -> mixer -> gate -> sums -> out
             \-> power meter             NCO -> sine and cosine /

The channel is rate-locked. It takes one sample on every clock where the
common ``cadence`` input is 0, and both filters share their adders over the
three clocks of the cadence. There is no backpressure inside the combiner,
and the latency is fixed.

Ports
-----

.. list-table:: Ports of ``sdf_combiner``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``clear``
     - in
     - Synchronous soft reset of the branch.
   * - ``cadence``
     - in
     - Common modulo-3 count. The accepting clock is 0.
   * - ``s_axis_tdata[c]``
     - in
     - Signed sample of carrier ``c`` as ``{Q[31:16], I[15:0]}``.
   * - ``s_axis_tvalid[c]``, ``s_axis_tready[c]``
     - in, out
     - AXI4-Stream handshake of carrier ``c``.
   * - ``carrier_cfg[c]``
     - in
     - ``enable``, ``group``, ``gain``, ``freq`` and ``meter_window``.
   * - ``group_limit_cfg``
     - in
     - ``window_log2`` and ``limit[g]`` of the group power limit.
   * - ``group_trip_clear[g]``
     - in
     - One-clock command that releases a tripped group.
   * - ``nco_phase[c]``, ``nco_sync[c]``
     - in
     - 32-bit phase, and the one-clock command that loads it.
   * - ``out``
     - out
     - ``comb_out_t``, see `Sums and output`_.
   * - ``underflow[c]``
     - out
     - One-clock pulse for a cadence clock without a sample.
   * - ``sum_saturation``
     - out
     - High in every clock whose ``x`` or ``x0`` saturated.
   * - ``group_trip[g]``, ``group_tripped[g]``
     - out
     - One-clock trip pulse and the held trip state.
   * - ``carrier_power[c]``, ``group_power[g]``
     - out
     - Results of the last power window.

A value "at clock ``t``" is taken by the edge that ends clock ``t``, and a
registered output computed from it appears at clock ``t + 1``.

Input acceptance
----------------

``s_axis_tready[c]`` is high on the clocks where ``cadence`` is 0,
``carrier_cfg[c].enable`` is high and the combiner is not flushing. It is
low on every other clock.

Every cadence-0 clock ``t`` starts one input period of every carrier. The
sample is ``s_axis_tdata[c]`` when ``tready`` and ``tvalid`` are both high
and zero otherwise. An enabled carrier that finds ``tvalid`` low outside the
flush gets a zero sample and pulses ``underflow[c]`` at ``t + 1``. The gain,
the group and the effective enable (the value of ``tready``) are taken at
the same clock and travel with the sample, so a change takes effect on a
sample boundary.

Carrier arithmetic
------------------

Every input period ``m`` yields six output samples ``y[6m]`` to ``y[6m+5]``.
The arithmetic applies to I and Q alike. ``>>`` is an arithmetic shift
(floor), ``sat16`` clamps to -32768 to 32767, and samples from before the
last flush count as zero.

.. code-block:: text

   a[m]    = sat16((a_in * gain + 2**13) >> 14)
   u[2m]   = (sum over i = 0..10 of H[i] * (a[m-i] + a[m-21+i]) + 2**16) >> 17
   u[2m+1] = a[m-10]
   y[3p+j] = (sum over i = 0..6 of G[3i+j] * u[p-i] + 2**16) >> 17,  j = 0, 1, 2

``gain`` is unsigned Q2.14, so 16384 is unity and the largest gain is
+12 dB. The half-band filter has 43 taps and the 3x filter 21. ``u`` and
``y`` need 18 bits and never saturate. Both filters are equiripple designs
for a 100 MHz NR carrier with the passband at +-49 MHz, built from canonical
signed digits. ``scripts/gen_combiner_coef.py`` generates the constant
package ``sdf_comb_table_pkg``.

.. list-table:: Filter coefficients, integers over 2\ :sup:`17`
   :header-rows: 1
   :widths: 12 88

   * - Filter
     - Coefficients
   * - ``H[0..10]``
     - 87, -243, 556, -1099, 1979, -3340, 5413, -8652, 14197, -26252, 82911
   * - ``G[0..20]``
     - 134, 932, 2258, 1805, -3697, -12613, -13766, 7359, 52457, 100892,
       121956, 100892, 52457, 7359, -13766, -12613, -3697, 1805, 2258, 932, 134

The cascade must meet the limits below. Image rejection is the ratio of a
passband tone to each of its images at ``f + k * 122.88 MHz`` (``k`` from 1
to 5), for the worst tone in the passband. The NCO and mixer spurs must stay
90 dB below the carrier (SFDR of 90 dBc), apart from the filter images.

.. list-table:: Interpolation response
   :header-rows: 1
   :widths: 52 16 32

   * - Quantity
     - Limit
     - From the coefficients
   * - Passband ripple over +-49 MHz, peak to peak
     - 0.02 dB
     - 0.015 dB
   * - Image rejection at 122.88 and 614.4 MHz offset
     - 76 dB
     - 76.5 dB
   * - Image rejection at 245.76 and 491.52 MHz offset
     -
     - 83.2 dB

NCO and mixer
~~~~~~~~~~~~~

Each carrier has a 32-bit NCO. ``carrier_cfg.freq`` is the signed phase
increment per 737.28 Msps sample, so the offset is
``freq * 737.28 MHz / 2**32``. With ``F(T)`` the value of ``freq`` at clock
``T - 11`` and ``f`` the last flush clock, the phase ``P(T)`` of sample 0 is
0 at clock ``f + 2`` and then::

   P(T+1) = (P(T) + 2 * F(T)) mod 2**32

Sample 1 of clock ``T`` uses ``(P(T) + F(T)) mod 2**32``, so a frequency
write takes effect on one clock boundary and the phase stays continuous.
The first sample after a flush is accepted at the first cadence-0 clock
``t1`` after ``f`` and leaves at ``t1 + 19`` with
``P = 2 * F * (t1 + 17 - f)``. The mixer takes the upper 16 bits of each
phase to the sine and cosine generator and rotates the sample::

   z.i = (y.i * cos - y.q * sin + 2**14) >> 15
   z.q = (y.i * sin + y.q * cos + 2**14) >> 15

``z`` needs 19 bits and never saturates. The NCO runs whether the carrier is
enabled or not.

Phase sync
~~~~~~~~~~

``nco_sync[c]`` high at clock ``s`` loads the phase of carrier ``c`` so that
``P(s + 12)`` is the value of ``nco_phase[c]`` at clock ``s``. The phase then
advances by the rule above, and sample 1 of clock ``s + 12`` uses
``P(s + 12) + F(s + 12)``. The load is a phase step on one clock boundary.
Latency, the other carriers and the enable are not affected.

A sync at a clock where ``clear`` is high is ignored. A sync after ``clear``
has fallen is taken while the flush still runs:

* With ``s <= f - 10`` the sync replaces the restart from zero, and the
  phase runs on from ``P(s + 12)`` through the flush.
* With ``s >= f - 9`` the restart happens (``P(f + 2) = 0``), and the sync
  then loads ``P(s + 12)`` as in traffic.

The same holds during the flush after reset. A later ``clear`` drops the
load.

Sums and output
---------------

A carrier is gated where its samples reach the sums. It passes if its
enable at acceptance was high and its group was not tripped at ``T - 3``,
with ``T`` the output clock. Otherwise its ``z`` is replaced by zero. With
``zg`` the gated samples::

   x[s]  = sat16(sum over all carriers of zg[s])
   x0[s] = sat16(sum over carriers with group 0 of zg[s])

``sum_saturation`` is high at an output clock where any of the eight values
of ``x`` and ``x0`` was clamped. Group 1 is ``x - x0``, exact while neither
sum saturates.

.. list-table:: Fields of ``out`` at output clock ``T``
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``x[s]``, ``x0[s]``
     - Composite and group-0 samples. Sample 0 is the earlier one.
   * - ``phase[c][s]``
     - Upper 16 bits of the NCO phase that the mixer used, gated or not.
       The CFR stages upconvert their pulses with it.
   * - ``energy[c]``
     - ``min((zg0.i^2 + zg0.q^2 + zg1.i^2 + zg1.q^2) >> 2, 2**32 - 1)`` of
       the two gated samples of carrier ``c``.
   * - ``enable[c]``
     - Carrier ``c`` passed the gate in this clock.
   * - ``group[c]``
     - Group of carrier ``c`` at acceptance.

Latency
-------

A sample accepted at clock ``t`` (period ``m``) gives ``y[6m]`` and
``y[6m+1]`` at clock ``t + 19``, ``y[6m+2]`` and ``y[6m+3]`` at ``t + 20``,
and ``y[6m+4]`` and ``y[6m+5]`` at ``t + 21``. No register changes the
latency.

Power meters
------------

The meter of carrier ``c`` sums ``a[m].i^2 + a[m].q^2`` over windows of
``2^W`` periods, with ``W`` the value of ``meter_window`` (0 to 15). Windows
start with the first period after a flush and count every period::

   carrier_power = floor(sum over the window / 2^W)

The result appears at clock ``t + 7``, with ``t`` the cadence-0 clock of the
window's last period, and is held until the next window ends. ``W`` is
taken at the end of the previous window.

The group meter sums ``p0 = |x0|^2`` and ``p1 = |x - x0|^2`` (at 17 bits)
of both samples of every output clock after a flush, over windows of
``2^W`` samples, with ``W`` the value of ``window_log2`` clamped to 1 to
20::

   group_power[g] = min(floor(sum of p_g over the window / 2^W), 2**32 - 1)

For a window whose last output clock is ``t_e``, ``group_power`` changes at
``t_e + 4``, and ``W`` is taken at ``t_e + 2`` for the next window. Both
meters read zero after reset and ``clear``.

Group power limit
-----------------

Group ``g`` trips when ``group_power[g]`` of a window exceeds ``limit[g]``
and the group is not tripped already. A limit of zero disables the check.
The trip raises ``group_trip[g]`` at ``t_e + 5`` and sets
``group_tripped[g]`` from the same clock, and the gate removes the group's
carriers from ``out`` from ``t_e + 8``. The cut has no ramp. The phase words
keep running, and the other group is not affected. ``group_trip_clear[g]``
at clock ``t`` releases the group at ``t + 1``, and its carriers return at
``t + 4``. A trip in the same clock wins over the clear, and a group that is
still too loud trips again.

The group limit must act before the branch power monitor sees the excess
(*DPD and PA protection*, section Trip). To meet that, choose the branch
``window_log2`` at least 4 above the group's and at least 9, set each group
limit about 3 dB above the planned power of that group, and set
``mean_limit`` to at least 1.5 times the sum of the group limits, times the
power gain from the combiner to the monitor (1 with CFR and an identity
DPD). The group limit does not bound peaks, so keep ``peak_limit`` above
the level that the CFR threshold leaves.

Reset, clear and flush
----------------------

``rst_n`` resets the control state: the flush counter, the traveling enable
and group bits, the NCOs, both meters and the trip state. ``clear`` returns
the same state to reset in the next clock. The delay lines are not reset.
Instead the combiner flushes for the first 22 clocks after reset, and while
``clear`` is high and for 22 clocks after it. The last flush clock ``f`` is
clock 21 after reset (the first clock with ``rst_n`` high is clock 0) or 22
clocks after the last clock with ``clear`` high. During the flush the delay
lines load zeros, ``s_axis_tready`` is low and ``out`` is zero up to clock
``f + 1``. Clock ``f + 2`` is the first output clock. It starts the group
power windows and the NCO phases at 0, apart from a phase loaded by a sync
(see `Phase sync`_).

In a branch, ``clear`` is the registered soft reset. It is high in the first
clock after ``rst_n`` is released and falls in the clock before the clock
``r`` where ``dac_valid`` rises, so ``f = r + 20``.

Sine and cosine generator
-------------------------

``sdf_sincos`` turns a 16-bit unsigned phase word ``phase`` (a full turn is
2\ :sup:`16`) into ``cos_out`` and ``sin_out``, signed 16 bits with a full
scale of 32767. The carrier mixers and the CFR upconversion both use it. It
has no reset, and its latency is ``SINCOS_LATENCY`` (4) clocks.

The phase ``p`` is split into the quadrant ``q = p[15:14]``, the step
``k = p[13:6]`` and the offset ``d = p[5:0] - 32``. Two 256-entry tables
hold the first quadrant at the step centres, and a first-order correction
moves them to the offset::

   S[k] = floor(131068 * sin(2*pi*(64*k + 32) / 65536) + 0.5)
   C[k] = floor(131068 * cos(2*pi*(64*k + 32) / 65536) + 0.5)
   e  = 201 * d
   sf = S[k] + ((e * C[k] + 2**20) >> 21)
   cf = C[k] - ((e * S[k] + 2**20) >> 21)
   s  = min((sf + 2) >> 2, 32767)
   c  = min((cf + 2) >> 2, 32767)

The quadrant then gives ``(cos_out, sin_out)`` as ``(c, s)``, ``(-s, c)``,
``(-c, -s)`` or ``(s, -c)`` for ``q`` from 0 to 3. The output never takes the
value -32768.

Verification
------------

The unit tests in ``dv/tests/combiner`` compare every output in every clock
with the reference model, for random carriers, gains, groups and frequencies
with underflow gaps, retunes, syncs in every flush phase, ``clear`` and a
6 dB gain step that trips one group. ``test_sincos`` checks every phase word
of ``sdf_sincos``. Run them with ``make test TEST_ARGS=dv/tests/combiner``.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 50 20 30

   * - Quantity
     - Value
     - Test of ``make test``
   * - Passband ripple over +-49 MHz
     - 0.013 dB
     - ``test_combiner_spectrum``
   * - Worst image rejection over 70 images
     - 77.7 dB
     - ``test_combiner_spectrum``
   * - NCO and mixer SFDR at 100.123 and -231.77 MHz
     - 95.6 dBc
     - ``test_combiner_spectrum``
   * - Largest error of ``sdf_sincos`` over all phase words
     - 0.874 LSB
     - ``test_sincos``
   * - SFDR of three tones through ``sdf_sincos``, worst tone
     - 95.8 dBc
     - ``test_sincos``
