Carrier combiner
================

The carrier combiner is the first unit of every branch. It accepts up to four
carriers at 122.88 Msps on AXI4-Stream, scales each one by its gain,
interpolates it by six to 737.28 Msps, shifts it to its own frequency offset
and sums the carriers into the composite ``x`` that the CFR stages receive. It
also forms the partial composite ``x0`` of operator group 0, forwards the
phase word and energy of every carrier, measures the power of every carrier
and of both groups, and removes a group whose power exceeds its limit.

Every carrier runs in its own channel (``sdf_carrier``) with this chain:

.. code-block:: text

   AXIS -> gain -> half-band 2x -> polyphase 3x -> mixer -> gate -> sums -> out
             \-> power meter             NCO -> sine and cosine /

The channel is rate-locked. It takes one sample every third clock, on the
clock where the common ``cadence`` input is 0, and both filters share their
adders over the three clocks of the cadence. There is no backpressure inside
the combiner, and the latency from an accepting handshake to ``out`` is
fixed.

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
     - ``enable``, ``group``, ``gain``, ``freq`` and ``meter_window`` of
       carrier ``c``. The CFR fields are not used here.
   * - ``group_limit_cfg``
     - in
     - ``window_log2`` and ``limit[g]`` of the group power limit.
   * - ``group_trip_clear[g]``
     - in
     - One-clock command that releases a tripped group.
   * - ``nco_phase[c]``
     - in
     - 32-bit phase that a sync loads into the NCO of carrier ``c``.
   * - ``nco_sync[c]``
     - in
     - One-clock command that loads ``nco_phase[c]``.
   * - ``out``
     - out
     - ``comb_out_t`` with ``x``, ``x0``, ``phase``, ``energy``, ``enable``
       and ``group``, see `Sums and output`_.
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

Timing is given in clocks. A value "at clock ``t``" is the value presented
during clock ``t``, so an input at clock ``t`` is taken by the edge that ends
clock ``t``, and a registered output computed from it appears at clock
``t + 1``.

Input acceptance
----------------

``s_axis_tready[c]`` is high on the clocks where ``cadence`` is 0,
``carrier_cfg[c].enable`` is high and the combiner is not flushing (see
`Reset, clear and flush`_). It is low on every other clock, for a disabled
carrier, while ``clear`` is high and during reset.

Every cadence-0 clock ``t`` starts one input period of carrier ``c``, whether
the carrier is enabled or not. Its sample ``a_in`` is ``s_axis_tdata[c]`` if
``s_axis_tready[c]`` and ``s_axis_tvalid[c]`` are both high, and zero
otherwise. An enabled carrier that finds ``s_axis_tvalid[c]`` low on a
cadence-0 clock ``t`` (outside the flush) gets a zero sample and pulses
``underflow[c]`` at clock ``t + 1``. The register file makes the pulse sticky.

The gain, ``group`` and the carrier's effective enable (the value of
``s_axis_tready[c]``) are taken at the same clock ``t`` and travel with the
sample through the channel, so a change takes effect on a sample boundary.

Carrier arithmetic
------------------

Every period ``m`` of a carrier yields six output samples ``y[6m]`` to
``y[6m+5]``. The arithmetic below applies to I and Q alike. ``>>`` is an
arithmetic shift (floor) and ``sat16`` clamps to -32768 to 32767. Samples of
periods before the last flush count as zero.

Gain
~~~~

``carrier_cfg.gain`` is unsigned Q2.14, so 16384 is unity and the largest
gain is 65535/16384 (+12 dB). The scaled sample is::

   a[m] = sat16((a_in * gain + 2**13) >> 14)

Half-band 2x interpolator
~~~~~~~~~~~~~~~~~~~~~~~~~

The half-band filter has 43 taps at 245.76 Msps. Its odd phase is a pure
delay and its even phase a symmetric 22-tap filter on the input samples, with
the coefficients ``H[0]`` to ``H[10]`` of the table below on the pairs::

   u[2m]   = (sum over i = 0..10 of H[i] * (a[m-i] + a[m-21+i]) + 2**16) >> 17
   u[2m+1] = a[m-10]

``u`` needs 18 bits and is never saturated.

Polyphase 3x interpolator
~~~~~~~~~~~~~~~~~~~~~~~~~

The 3x filter has 21 taps ``G[0]`` to ``G[20]`` at 737.28 Msps, split into
three phases of seven taps::

   y[3p+j] = (sum over i = 0..6 of G[3i+j] * u[p-i] + 2**16) >> 17,  j = 0, 1, 2

``y`` needs 18 bits and is never saturated.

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

Both filters are equiripple designs for a 100 MHz NR carrier with the
passband at +-49 MHz. Each coefficient is built from its canonical signed
digits as shifts and adds. The half-band filter evaluates I and Q on two
successive clocks of the cadence, and each 3x phase serves the even and the
odd half-band sample on two of the three clocks. The constant table
``sdf_comb_table_pkg`` holds the digits and is generated by
``scripts/gen_combiner_coef.py``.

The cascade must meet the limits of the next table. Image rejection is the
ratio of a passband tone to each of its images at ``f + k * 122.88 MHz``
(``k`` from 1 to 5), taken over the worst tone in the passband. The last
column is the response computed from the coefficients, and the measured
figures are given under `Verification`_.

.. list-table:: Interpolation response of the cascade
   :header-rows: 1
   :widths: 52 16 32

   * - Quantity
     - Limit
     - From the coefficients
   * - Passband ripple over +-49 MHz, peak to peak
     - 0.02 dB
     - 0.015 dB
   * - Passband gain
     -
     - 0.000 dB
   * - Image rejection, images at 122.88 and 614.4 MHz offset
     - 76 dB
     - 76.5 dB
   * - Image rejection, images at 245.76 and 491.52 MHz offset
     -
     - 83.2 dB

NCO and mixer
~~~~~~~~~~~~~

Each carrier has a 32-bit NCO. ``carrier_cfg.freq`` is the phase increment
per 737.28 Msps sample (a full turn is 2\ :sup:`32`), so the offset is
``freq * 737.28 MHz / 2**32`` with ``freq`` read as a signed number. Let
``T`` be an output clock and ``F(T)`` the value of ``carrier_cfg.freq`` at
clock ``T - 11``. The phase ``P(T)`` of sample 0 is 0 at clock ``f + 2``, with
``f`` the last flush clock (see `Reset, clear and flush`_), and then::

   P(T+1) = (P(T) + 2 * F(T)) mod 2**32

Clock ``f + 2`` is the first clock on which ``out`` is not forced to zero.
The first sample after the flush is accepted at the first cadence-0 clock
``t1`` after ``f`` (``f + 1``, ``f + 2`` or ``f + 3``), and its first pair
leaves at ``t1 + 19`` with ``P = 2 * F * (t1 + 17 - f)`` for a constant
``F``, which is ``2 * F * 18`` when ``t1 = f + 1``.

Sample 0 of clock ``T`` uses ``P(T)`` and sample 1 uses
``(P(T) + F(T)) mod 2**32``. A frequency write therefore takes effect on one
clock boundary, for both samples of that clock, and the phase stays
continuous. The mixer feeds the upper 16 bits of each phase to the sine and
cosine generator and rotates the sample::

   z.i = (y.i * cos - y.q * sin + 2**14) >> 15
   z.q = (y.i * sin + y.q * cos + 2**14) >> 15

``z`` needs 19 bits and is never saturated. The NCO runs whether the carrier
is enabled or not.

Phase sync
~~~~~~~~~~

``nco_sync[c]`` high at clock ``s`` loads the phase of carrier ``c``, so
that::

   P(s + 12) = nco_phase[c] at clock s

and the phase advances from there by the rule above. Sample 1 of clock
``s + 12`` uses ``(P(s + 12) + F(s + 12)) mod 2**32``. The phase of clock
``s + 11`` and earlier is not affected, so the load is a phase step on one
clock boundary and the phase word on ``out`` follows it in the same clock.
Nothing else changes. The carrier's samples keep their latency, and the
other carriers, whose ``nco_sync`` is low, are not touched. The sync does
not depend on the enable of the carrier.

A sync at a clock ``s`` where ``clear`` is high is ignored. A sync after
``clear`` has fallen is taken although the flush still runs, with ``f`` the
last flush clock:

* With ``s <= f - 10`` the sync replaces the restart of `Reset, clear and
  flush`_. The phase advances from ``P(s + 12)`` by the rule above through
  the rest of the flush, so ``P(f + 2)`` is ``nco_phase[c]`` plus ``2 * F``
  for every clock from ``s + 12`` to ``f + 1`` (for a constant ``F``),
  exactly as in a branch that was not flushing.
* With ``s >= f - 9`` the restart happens as usual (``P(f + 2) = 0``), and
  the sync then loads ``P(s + 12)`` as in traffic.

The same holds for a sync during the flush after reset. ``clear`` in a
later clock drops the load and returns the NCO to the restart from zero.

The spurs of the NCO and mixer must stay at least 90 dB below the carrier
(SFDR of 90 dBc), apart from the filter images at multiples of 122.88 MHz
from it, which the image rejection above covers. The truncation of the
phase to 16 bits and the amplitude error of the sine and cosine generator
set this level.

Sums and output
---------------

A carrier is gated in the clock where its samples reach the sums. It is
passed if its enable at acceptance was high and its group was not tripped
three clocks before the output clock (``group_tripped`` at ``T - 3``).
Otherwise its ``z`` is replaced by zero. With ``zg`` the gated samples::

   x[s]  = sat16(sum over all carriers of zg[s])
   x0[s] = sat16(sum over carriers with group 0 of zg[s])

``sum_saturation`` is high at the output clock where any of the eight values
of ``x`` and ``x0`` was clamped. Group 1 is ``x - x0``, which is exact as
long as neither sum saturates.

.. list-table:: Fields of ``out`` at output clock ``T``
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``x[s]``, ``x0[s]``
     - The composite and group-0 samples. Sample ``s = 0`` is the earlier
       one.
   * - ``phase[c][s]``
     - The upper 16 bits of the NCO phase that the mixer used for sample
       ``s`` of carrier ``c`` in this clock, whether the carrier is gated or
       not. The CFR stages upconvert their cancellation pulses with it.
   * - ``energy[c]``
     - ``min((zg0.i^2 + zg0.q^2 + zg1.i^2 + zg1.q^2) >> 2, 2**32 - 1)`` of
       the two gated samples of carrier ``c``, in the scale of the
       composite.
   * - ``enable[c]``
     - High if carrier ``c`` is passed by the gate in this clock.
   * - ``group[c]``
     - The group that carrier ``c`` had at acceptance.

Latency
-------

A sample accepted at clock ``t`` (period ``m``) reaches ``out`` after a fixed
19 clocks. ``y[6m]`` and ``y[6m+1]`` leave at clock ``t + 19``, ``y[6m+2]``
and ``y[6m+3]`` at ``t + 20``, and ``y[6m+4]`` and ``y[6m+5]`` at ``t + 21``,
always as samples 0 and 1 of ``x``. No register changes the latency.

Power meters
------------

Carrier power
~~~~~~~~~~~~~

The meter of carrier ``c`` measures ``a[m].i^2 + a[m].q^2`` (after the gain)
over windows of ``2^W`` periods, with ``W`` the value of
``carrier_cfg.meter_window`` (0 to 15). Windows start with the first period
after a flush and count every period, also those of a disabled carrier or an
underflow. The result is::

   carrier_power = floor(sum over the window / 2^W)

in LSB squared of the 16-bit sample, up to 2\ :sup:`31`. It appears at clock
``t + 7``, with ``t`` the cadence-0 clock of the window's last period, and is
held until the next window ends. ``W`` is taken at the end of the previous
window, or at the end of the flush for the first window. It reads zero after
reset and ``clear``.

Group power
~~~~~~~~~~~

The group meter measures ``p0 = |x0|^2`` and ``p1 = |x - x0|^2`` of both
samples of every output clock after a flush, with ``x - x0`` taken at 17 bits.
A window holds ``2^W`` samples (``2^(W-1)`` clocks), with ``W`` the value of
``group_limit_cfg.window_log2`` clamped to the range 1 to 20::

   group_power[g] = min(floor(sum of p_g over the window / 2^W), 2**32 - 1)

For a window whose last output clock is ``t_e``, ``group_power`` changes at
``t_e + 4``. ``W`` is taken at ``t_e + 2`` for the next window, and at the
last flush clock for the first one.

Group power limit
-----------------

Group ``g`` trips when a window's ``group_power[g]`` exceeds
``group_limit_cfg.limit[g]`` and the group is not tripped already. A limit of
zero disables the check. The limit is compared at ``t_e + 4``, and a trip
raises ``group_trip[g]`` for the clock ``t_e + 5`` and sets
``group_tripped[g]`` from the same clock. The gate then removes every carrier
of that group from ``out`` from clock ``t_e + 8``. The cut has no ramp, so
it splatters for one clock, which is acceptable for a group that is going
off the air. Its phase words keep running, and the other group's samples,
phases and energies stay exactly as they would be without the excess.

``group_trip_clear[g]`` at clock ``t`` releases the group at ``t + 1``, so its
carriers return to ``out`` at ``t + 4``. A trip in the same clock wins over
the clear. If the group is still too loud, the next window trips it again.

The group limit must act before the branch power monitor sees the excess.
The monitor trips as soon as the energy of its current window exceeds
``mean_limit * 2^Wb`` (see *DPD and PA protection*, section Trip). A group that jumps above its limit is removed from
``out`` at most ``2^(Wg+1) + 16`` samples after the jump, because the first
window that lies entirely after the jump exceeds the limit and trips it.
The monitor is therefore safe if::

   mean_limit >= A * (limit[0] + limit[1] + (r - 1) * Lmax * (2^(Wg+1) + 16) / 2^Wb)

where ``Wg`` and ``Wb`` are the group and branch ``window_log2``, ``Lmax`` the
larger group limit, ``r`` the largest ratio by which a group's power can
rise in one step (4 for the 6 dB case) and ``A`` the power gain from the
combiner output to the monitor (1 with CFR and an identity DPD). To meet
it, choose ``Wb >= Wg + 4`` and ``Wb >= 9``, set each group limit about 3 dB
above the planned power of that group, and set ``mean_limit`` to at least
``1.5 * A`` times the sum of the group limits. The group limit does not
bound peaks, and you must keep the branch ``peak_limit`` above the level
that the CFR threshold leaves.

Reset, clear and flush
----------------------

``rst_n`` resets all control state: the flush counter, the traveling enable
and group bits, the NCOs, both power meters and the trip state. ``clear``
returns the same state to its reset value in the clock after it is seen.
The datapath delay lines are not reset. Instead, the combiner flushes after
reset and after ``clear``. The flush lasts for the first 22 clocks after
reset, and while ``clear`` is high and for 22 clocks after its last high
clock. The last flush clock ``f`` is therefore clock 21 after reset (the
first clock with ``rst_n`` high is clock 0), or the clock 22 clocks after
the last clock with ``clear`` high. During the flush the filter delay lines
load zeros, every input is taken as zero, ``s_axis_tready`` is low, and
``out`` is zero from the clock after the first flush clock up to clock
``f + 1``. Clock ``f + 2`` is the first output clock after the flush. It
starts the group power windows and the NCO phases at 0, except the phases
loaded by a sync after ``clear`` fell and at least 10 clocks before ``f``
(see `Phase sync`_).

In a branch, ``clear`` is the registered soft reset and goes low in the
clock where ``dac_valid`` rises (clock ``r``), so ``f = r + 21`` and the NCO
phases are 0 at clock ``r + 23``. Nothing in the output depends on the
contents of a register before reset.

Sine and cosine generator
-------------------------

``sdf_sincos`` turns a 16-bit phase word into a cosine and a sine. The
carrier mixers and the CFR upconversion both use it. It is a pure datapath
with no reset, and its latency is ``SINCOS_LATENCY`` (4) clocks. The phase
presented before clock edge ``t`` appears on ``cos_out`` and ``sin_out``
after edge ``t + 3``.

.. list-table:: Ports of ``sdf_sincos``
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``phase``
     - 16
     - Unsigned phase word. A full turn is 2\ :sup:`16`.
   * - ``cos_out``, ``sin_out``
     - 16
     - Signed outputs with a full scale of 32767.

The phase ``p`` is split into the quadrant ``q = p[15:14]``, the coarse step
``k = p[13:6]`` and the offset ``d = p[5:0] - 32`` from the centre of the step.
Two 256-entry tables hold the first quadrant at the step centres with two bits
more than the output::

   S[k] = floor(131068 * sin(2*pi*(64*k + 32) / 65536) + 0.5)
   C[k] = floor(131068 * cos(2*pi*(64*k + 32) / 65536) + 0.5)

A first-order correction moves the table values to the offset angle. The
product ``201 * d`` stands for the angle ``d * 2*pi / 65536`` on a scale of
2\ :sup:`21`, so no general multiplier is needed for the angle. With ``>>`` an
arithmetic shift (floor)::

   e  = 201 * d
   sf = S[k] + ((e * C[k] + 2**20) >> 21)
   cf = C[k] - ((e * S[k] + 2**20) >> 21)
   s  = min((sf + 2) >> 2, 32767)
   c  = min((cf + 2) >> 2, 32767)

The quadrant then rotates the result.

.. list-table:: Quadrant rotation
   :header-rows: 1

   * - ``q``
     - ``cos_out``
     - ``sin_out``
   * - 0
     - ``c``
     - ``s``
   * - 1
     - ``-s``
     - ``c``
   * - 2
     - ``-c``
     - ``-s``
   * - 3
     - ``s``
     - ``-c``

The output amplitude is 32767, and a product with ``cos_out`` is normally
shifted right by 15. The output never takes the value -32768. Its accuracy
is given under `Verification`_.

Verification
------------

The unit tests in ``dv/tests/combiner`` compare every output of the combiner
in every clock with a Python model written from this document, and measure
the figures below on the same runs. Run them with
``make test TEST_ARGS=dv/tests/combiner`` or with
``PYTHONPATH=dv python3 -m pytest -q dv/tests/combiner``.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_sincos``
     - Every phase word of ``sdf_sincos`` bit-true, its largest error, and
       the SFDR of three tones.
   * - ``test_combiner_bit_true``
     - Every output port in every clock for random carriers, gains, groups
       and frequencies with underflow gaps, a retune, a gain step, a group
       change and a ``clear``. A retune and a disable in mid-stream leave
       the other carriers bit-identical to a run without them.
   * - ``test_combiner_spectrum``
     - Passband ripple and image rejection with a 14-tone input, and the
       SFDR of the NCO and mixer with a constant input at two offsets.
   * - ``test_combiner_sync``
     - Every output port in every clock against the model for syncs in
       traffic, on one carrier and on all four, in the first clock after
       ``clear`` falls, during ``clear`` and during the flush after reset.
       The unselected carriers stay bit-identical to a run without the
       sync.
   * - ``test_combiner_group_limit``
     - A 6 dB gain step on a group-0 carrier trips group 0 once and removes
       it until the clear, and group 1 stays bit-identical to a run without
       the step. A clear while the group is still too loud trips it again,
       and a limit of zero never trips.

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
   * - NCO and mixer SFDR outside the filter images, at 100.123 and
       -231.77 MHz
     - 95.6 dBc
     - ``test_combiner_spectrum``
   * - Largest error of ``sdf_sincos`` against
       ``32767 * cos(2*pi*p / 65536)`` over all 65,536 phase words
     - 0.874 LSB
     - ``test_sincos``
   * - SFDR of three tones from a 32-bit phase accumulator whose upper 16
       bits feed ``sdf_sincos``, worst tone
     - 95.8 dBc
     - ``test_sincos``
