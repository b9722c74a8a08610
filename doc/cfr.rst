CFR cancellation
================

Each branch has two CFR stages in series. A stage takes the composite from
the combiner or from the stage before it, finds its peaks with the peak
detector (see *CFR peak detection*), and subtracts band-limited cancellation
pulses from a delayed copy of the composite. The cancellation part of the
stage contains the pulse allocator, eight cancellation pulse generators, the
EVM budget gate, the per-carrier sums, the upconversion and the subtractor.
The per-branch pulse table holds the pulse shapes of both stages.

Every pulse is built per carrier. A peak's part for operator group ``g`` is
cancelled only in the carriers of group ``g``, each carrier with its own
pulse shape and at its own frequency, and each pulse is placed at the
peak's quarter-sample position. The pulse spans ``PULSE_SPAN`` samples
(``CFG.pulse_span``, 128 by default), which holds the main lobe of the
pulse of a 20 MHz carrier, the narrowest that the test plans use, so most
of the noise that a pulse injects falls inside the carrier that pays for
it.

Ports
-----

.. list-table:: Ports of ``sdf_cfr_stage``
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
     - Soft reset of the branch, see `Reset and soft reset`_.
   * - ``stage_cfg``
     - in
     - ``cfr_stage_cfg_t`` of this stage, see `Settings`_.
   * - ``carrier_cfg``
     - in
     - ``carrier_cfg_t`` of the four carriers of the branch.
   * - ``pulse_table``
     - in
     - The branch's pulse table from ``sdf_pulse_table``.
   * - ``in``
     - in
     - ``cfr_bus_t``: the composite and its side information (``main``) and
       the cancellation of the stages before this one (``cancel``).
   * - ``out``
     - out
     - ``cfr_bus_t`` after this stage.
   * - ``peak_drop[g]``
     - out
     - One-clock strobe, a peak of group ``g`` found no generator.
   * - ``budget_refusal[c]``
     - out
     - One-clock strobe, the budget gate admitted less than the full
       pulse part of carrier ``c`` (at a raised level, a fraction or
       nothing).

Apart from ``x`` and ``x0`` (and ``cancel``), every field of ``in.main``
(``xr``, ``xr0``, ``phase``, ``energy``, ``enable``, ``group``) leaves on
``out.main`` unchanged and with the same delay as ``x``, so the next stage
sees the phase words, energies and carrier state of the samples it
receives. ``xr`` and ``xr0`` are the composite and its group 0 part before
any cancellation. ``sdf_branch`` drives them from the combiner's ``x`` and
``x0``, and the peak detector uses them for the group split.

Latency
-------

A sample that enters the stage in clock ``u`` leaves in clock ``u + L``, with
the stage latency

``L = STAGE_LATENCY = PEAK_LATENCY + 25 + PULSE_SPAN / 4``

clocks (``sdf_cfr_stage_pkg::STAGE_LATENCY``), which is 96 clocks with a
``PEAK_LATENCY`` of 39 and the default span. The constant 25 is the grant
delay (14), the generator (5), the sums (2) and the output (4). ``L``
does not depend on any setting. It is the latency from a
peak's sample at the stage input to the first sample of its pulse at the
subtractor, plus half of the pulse span, so the centre of every pulse lands
on the sample of its peak, shifted by the peak's quarter offset.

Every field of ``in`` travels through the same delay. The two long
segments of this delay, up to the peak record and from there to the
upconversion, are held in ``sdf_ram_1r1w`` register files, and the short
segments near the subtractor in flip-flops.

Sample ``n`` of the stage input is slot ``n mod 2`` of clock ``floor(n /
2)``. A peak record that leaves the peak detector in clock ``P`` with slot
``s`` refers to the peak sample ``n_k = 2 * (P - PEAK_LATENCY) + s``. Its
clocks in the stage are named as follows.

.. list-table:: Clocks of one peak
   :header-rows: 1
   :widths: 30 70

   * - Clock
     - Event
   * - ``P``
     - The peak record is valid. The stage picks each carrier's group,
       enable bit and phase word of the peak sample.
   * - ``P + 1``
     - The stage reads each carrier's weight.
   * - ``P + 2``
     - The budget gate chooses each carrier's level step.
   * - ``P + 13``
     - The allocator decides.
   * - ``A = P + 14``
     - The grant (or ``peak_drop``) is valid and the budget gate decides
       the fraction of every carrier's part.
   * - ``A + 1``
     - ``budget_refusal`` is valid. The generator runs its first count.

Coefficients
------------

For every valid record the stage forms one coefficient per carrier ``c``
from the record's group parts ``q_g`` and carry ``K_g``, its ratio ``t``
(see *CFR peak detection*, section Peak record), and the carrier's level
step ``s_c`` from the budget gate (see `EVM budget gate`_). ``g`` is the
carrier's group bit and ``w_c`` its CFR weight, both taken from the peak
sample. ``theta_c`` is the carrier's phase at the interpolated peak point,

``theta_c = (phase[c][slot] + floor(k * F_c / 2**18)) mod 2**16``

where ``phase[c][slot]`` is the phase word of the peak sample (of the clock
that entered the stage ``PEAK_LATENCY`` clocks before the record), ``k``
the record's quarter offset and ``F_c`` the carrier's frequency word read
as a signed 32-bit number. Without this correction a pulse placed half a
sample away from its sample would cancel the peak with the carrier's phase
of that sample, which is 0.8 rad wrong for a carrier at 180 MHz. With
``>>`` an arithmetic shift (floor), ``sat18`` a clamp to the signed 18-bit
range, and ``cos``, ``sin`` the outputs of ``sdf_sincos`` for ``theta_c``
(see *Carrier combiner*, *Sine and cosine generator*), the steps are:

#. Level factor. ``h_c = max(0, 2**18 - ((R[s_c] * t + 2**13) >> 14))``,
   where ``R`` is the level table below. ``h_c`` approximates ``2**18 * (1
   - R[s_c] * T / (16384 * |p|))``, the fraction of the peak value that
   lies above the raised level.
#. Group excess, for I and Q separately. ``a = ((q_g * h_c + 2**17) >> 18)
   + K_g``. If ``a.i * p.i + a.q * p.q <= 0``, with ``p = q_0 + q_1``,
   then ``a = 0``, because the group has already cancelled its share.
#. Weight and rotation::

      v_i = sat18((a.i * w_c + 2**14) >> 15)
      v_q = sat18((a.q * w_c + 2**14) >> 15)
      gamma_c.i = sat18((v_i * cos + v_q * sin + 2**14) >> 15)
      gamma_c.q = sat18((v_q * cos - v_i * sin + 2**14) >> 15)

In stage 0 the carries are zero, and at step 0 ``a`` is the group's part of
``alpha = p * (1 - T / |p|)``. The weights of a group's enabled carriers
should sum to one (32768), so the pulses of a group add up to the group's
excess at the peak. Each level step raises the level by 0.25 dB, and step 8
refuses the part.

.. list-table:: Level table ``R`` (Q2.14)
   :header-rows: 1
   :widths: 12 11 11 11 11 11 11 11 11

   * - Step
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``R``
     - 16384
     - 16862
     - 17355
     - 17862
     - 18383
     - 18920
     - 19472
     - 20041

``R[s]`` is ``round(16384 * 10**(s / 80))``.

Pulse allocator
---------------

The allocator keeps the busy state and owner group of the eight generators.
The guaranteed shares are clamped to the generators, group 0 first:
``q_0 = min(G_0, 8)`` and ``q_1 = min(G_1, 8 - q_0)``, where ``G_g`` is
``stage_cfg.guaranteed[g]``. If the programmed shares sum past eight, group 1
therefore loses the excess. A group's unused share is ``max(q_g - b_g, 0)``,
where ``b_g`` counts the busy generators that group ``g`` owns.

In clock ``P + 11`` the peak's owner group ``o`` may take a generator if
the number of free generators is larger than the unused share of the other
group. It then takes the lowest-numbered free generator and owns it.
Otherwise the peak is dropped and ``peak_drop[o]`` is asserted in clock
``A``. A dropped peak stays in the signal for the next stage.

With ``N = PULSE_SPAN / 2``, the pulse length in clocks (64 by default), a
generator granted in clock ``A`` for a peak in slot ``s`` is busy in clocks
``A`` to ``A + N - 2 + s`` and can be granted again from clock ``A + N +
s``. Its last pulse sample leaves the generator in clock ``A + N + s``, and
the next peak's first sample follows in the clock after. The allocator never
grants a busy generator. The stage checks this, and that no generator is
granted twice within ``N - 1`` clocks, with concurrent assertions.

Pulse generators
----------------

A generator granted in clock ``A`` runs counts ``j = 0`` to ``N - 1 + s`` in
clocks ``A + 1`` to ``A + N + s``. Count ``j`` covers the two samples at
offsets ``d = 2 j + m - N - s`` from the peak sample, for slot ``m`` of the
clock. A peak in slot 0 thus spans offsets ``-N`` to ``N - 1`` and a peak in
slot 1 offsets ``-N - 1`` to ``N``. With ``k`` the record's quarter offset
(``quarter - 2``, from -2 to 1), the pulse of carrier ``c`` is

``g_c(d) = G_c[|4 d - k|]`` for ``|4 d - k| < 2 * PULSE_SPAN``, and 0
otherwise,

where ``G_c[i]`` is entry ``i`` of the carrier's pulse table, the pulse
``i / 4`` samples from its centre, read in clock ``A + 2 + j``. The
pulse is therefore centred on the interpolated peak point ``4 n + k`` rather
than on the sample. The generator's contribution to carrier ``c`` at offset
``d`` is the full product ``gamma_c * g_c(d)``, with 34-bit real and
imaginary parts. ``gamma_c`` is the coefficient that the EVM budget gate lets
through, which can be a fraction of the one above. A refused or disabled
part has ``gamma_c = 0``.

The pulse table is read in every count, so a table write takes effect on
pulses in flight from the next count on. Write the table while the stage is
idle (threshold at its largest) if that matters.

Cancellation signal
-------------------

For every carrier and sample the stage sums the products of all eight
generators and scales the sum back to the sample scale::

   c_c(n) = sat18((sum over generators of gamma_c * g_c(n - n_k) + 2**13) >> 14)

``c_c(n)`` is zero while the carrier's ``enable`` bit of sample ``n`` is low,
so a disabled carrier stops receiving cancellation from its first disabled
sample on, including the rest of pulses in flight. ``c_c`` is the carrier's
baseband cancellation signal.

Each carrier's signal is moved to its frequency with the carrier's phase
word of the same sample, ``cos`` and ``sin`` again from ``sdf_sincos``::

   r_i(n) = c_c.i * cos - c_c.q * sin
   r_q(n) = c_c.i * sin + c_c.q * cos
   R(n)   = (sum over all carriers of r(n) + 2**14) >> 15
   R0(n)  = (sum over carriers with group bit 0 of r(n) + 2**14) >> 15

and subtracted from the delayed composites with saturation to 16 bits::

   out.x(n)  = sat16(in.x(n) - R(n))
   out.x0(n) = sat16(in.x0(n) - R0(n))

The group bit for ``R0`` is the one of sample ``n``, so a group reassignment
moves the rest of a pulse in flight from ``x0`` to ``x - x0`` or back,
while its coefficients keep the values latched at its start.

The cancellation bus carries every carrier's baseband cancellation of all
stages so far::

   out.cancel[c](n) = sat18(in.cancel[c](n) + c_c(n))

EVM budget gate
---------------

The gate keeps, per carrier and stage, two power meters and two energy
registers. ``P_c`` and ``Q_c`` accumulate the carrier's energy with a slow
and a fast leak, ``B_c`` the measured energy of the cancellation that the
carrier receives, and ``F_c`` the predicted energy of admitted parts still
in flight. All four are 48-bit unsigned registers. With ``lambda =
stage_cfg.leak_shift`` and ``mu = max(lambda - 4, 0)``, a sample entering
in clock ``u`` feeds the meters and ``B_c`` in clock ``u + TAP``, with
``TAP = STAGE_LATENCY - 1``::

   P_c <= sat48(P_c - (P_c >> lambda) + e_c(u))
   Q_c <= sat48(Q_c - (Q_c >> mu) + e_c(u))
   W   =  sat48(B_c - (B_c >> lambda) + m_c(u))
   B_c <= min(max(W, Z_c - (Z_c >> 2)), Z_c)

``e_c(u)`` is ``in.main.energy[c]`` of clock ``u``, which holds a quarter
of the energy of the carrier's two samples (see *Carrier combiner*, *Sums
and output*). The allowance below makes up for that factor. ``m_c(u)`` is the
energy of the cancellation ``t_c`` over both samples of clock ``u``,
``sum(t.i**2 + t.q**2)``. In stage 0, ``t_c = c_c``. In a later stage,
``t_c = in.cancel[c] + c_c`` without saturation, the total that the carrier
receives from all stages up to this one.

The allowance follows the lower of the two meters, with the fast one scaled
to the slow one's time constant::

   Z_c = min(2**48 - 1, (min(P_c, Q_c << (lambda - mu)) * k_c) >> 30)

with ``k_c = (beta_c**2 * f) >> 16``, where ``beta_c`` is the EVM budget and
``f`` the stage's share, ``stage_cfg.budget_share`` in stage 0 and 65536
(one) in later stages. ``Z_c`` in a clock uses ``P_c``, ``Q_c`` and ``k_c``
of three clocks earlier, and ``k_c`` in a clock uses the settings of three
clocks earlier. The clamp of ``B_c`` uses ``Z_c`` of the same clock.

The clamp keeps the unspent allowance ``Z_c - B_c`` at or below a quarter
of ``Z_c``. A carrier that receives no cancellation for a long time
therefore cannot save more than a quarter of its allowance, and it cannot
spend a larger saving in a burst later. A burst of a quarter of the
allowance adds at most 18% to the error energy of a 0.5 ms slot at the
default leak (2\ :sup:`15` of 184,320 clocks), which raises the slot's EVM
by 8.5%, so a slot stays within the budget plus 0.3 points for budgets up
to 3.5%. After a drop of the carrier's power, the fast meter lowers ``Z_c`` within about 2\ :sup:`mu` clocks, and the
clamp from above lowers ``B_c`` with it, so the carrier spends at the rate
its new power allows instead of waiting for the slow meter. The clamp from
above also forgets cancellation beyond the allowance, for example when
the measured energy of overlapping pulses exceeds their prediction. The
slow meter sets the allowance in steady operation, so its time constant
(2\ :sup:`lambda` clocks, 0.36 ms at the default 17) is close to the
0.5 ms slot over which EVM is measured.

A part admitted in clock ``A`` with predicted energy ``E`` is part of ``F_c``
in clocks ``A + 1`` to ``A + N + 11``. By then its last sample has been
measured into ``B_c``::

   E_c = ((gamma_c.i**2 + gamma_c.q**2) * eps_c) >> 10

Each part is admitted in two steps. The level step is chosen first, from
how much allowance is left. In clock ``P + 2`` the gate sets ``s_c`` to the
number of ``j`` from 1 to 8 for which

``32 * (B_c(P + 1) + F_c(P + 2)) >= (24 + j) * Z_c(P + 2)``

The clamp keeps ``B_c`` at or above 24/32 of ``Z_c``, so ``s_c`` is 0
while more than 7/32 of the allowance is left, rises by one for every 1/32
less, and is 8 (refused) when nothing is left. The coefficient is then
formed at the raised level, as set in `Coefficients`_. A peak whose
magnitude is below the raised level gets no part from the carrier, and a
larger peak is still cancelled down to the raised level. The budget is
therefore spent on the largest peaks when it runs short, and a lower
threshold spends less of it on small peaks. In the study the PAPR stayed
within 0.1 dB for thresholds from 6.6 to 7.8 dB (see *Verification plan*,
section CFR study).

In clock ``A`` the gate then tries the part in sixteenths. It admits the
largest ``r`` from 16 down to 1 that passes

``B_c(A - 1) + ((E_c * r**2) >> 8) + F_c(A) <= Z_c(A)``

where ``B_c(A - 1)`` is the bucket's value one clock earlier. The generator
gets ``gamma_c`` scaled by ``r / 16``, with the real and imaginary parts
each rounded toward zero::

   gamma_c.i <= sign(gamma_c.i) * ((|gamma_c.i| * r) >> 4)
   gamma_c.q <= sign(gamma_c.q) * ((|gamma_c.q| * r) >> 4)

and ``(E_c * r**2) >> 8`` enters ``F_c``. Rounding toward zero keeps the
charge at or above the predicted energy of the coefficient that goes in,
because ``|gamma_c|**2`` falls by at least ``r**2 / 256``. For example,
``gamma_c = (-9, -3)`` with ``eps_c = 7680`` has ``E_c = 675``. At ``r =
8`` the generator gets ``(-4, -1)`` and ``F_c`` is charged 168, where ``(-4,
-1)`` alone predicts 127. If no ``r`` passes, ``gamma_c`` is set to zero.

``budget_refusal[c]`` is asserted in clock ``A + 1`` whenever less than the
full part at step 0 goes in (``s_c > 0``, ``r < 16`` or a refusal), so it
counts the raised levels and fractions as well as the parts set to zero.
The enable bit and ``gamma_c = 0`` are tested first. Parts of a carrier
whose ``enable`` bit at the peak sample is low, and parts with ``gamma_c =
0``, are neither admitted nor refused, and they carry no pulse. A dropped
peak does not reach the gate. A peak whose parts are all refused still
holds its generator.

The measured energy charges the coherent overlap of pulses that a sum of
per-pulse energies would miss, and the prediction charges the pulses that
have been admitted but not yet measured.

Stage 0 checks its own cancellation against its share ``f =
stage_cfg.budget_share``. Every later stage measures the total cancellation
of the carrier, its own and that of the stages before it, and checks it
against the full budget (``budget_share`` is ignored). The reason
is that two stages can cancel the same peak. With the first threshold above
the second, the second stage finds what is left of a peak at the same
position and cancels it with a pulse of the same phase and shape, so the two
pulses add in amplitude. If each stage checked only its own pulses against
its own share, two pulses charged at 0.2\ :sup:`2` each would put 0.4\
:sup:`2` into the carrier and its EVM would pass the budget unnoticed.
Measuring the sum charges that coherent addition. The carry of the peak
record (see *CFR peak detection*, section Group split) makes sure that a
later stage asks each group only for the part of a peak that it has not
cancelled yet, so a part refused to one group is not charged to the other.

Settings
--------

.. list-table:: Fields used by the cancellation
   :header-rows: 1
   :widths: 32 16 52

   * - Field
     - Format
     - Meaning
   * - ``carrier_cfg[c].cfr_weight``
     - unsigned Q1.15
     - ``w_c``, the carrier's part of its group's excess.
   * - ``carrier_cfg[c].evm_budget``
     - unsigned Q0.16
     - ``beta_c``, the EVM budget as an amplitude ratio (``0x0666`` is
       2.5%).
   * - ``carrier_cfg[c].pulse_energy``
     - unsigned Q6.10
     - ``eps_c``, the energy of the carrier's pulse on the sample grid,
       ``round(1024 * sum over d from -N + 1 to N - 1 of (G_c[4 |d|] /
       16384)**2)``.
   * - ``stage_cfg.budget_share``
     - unsigned Q0.16
     - ``f`` of stage 0 (``0x8000`` is one half). Stage 1 ignores it.
   * - ``stage_cfg.leak_shift``
     - 0 to 31
     - ``lambda``, 17 after reset. Values above 17 can saturate ``P_c``
       at full-scale power.
   * - ``stage_cfg.guaranteed[g]``
     - 0 to 15
     - ``G_g``, generators guaranteed to group ``g``.
   * - ``stage_cfg.threshold``, ``stage_cfg.pulse_len``
     - see *CFR peak detection*
     - Used by the peak detector only.

A change of ``evm_budget`` or ``budget_share`` reaches the gate 6 clocks
later. Every other field acts in the clock given above.

Choosing the weights
~~~~~~~~~~~~~~~~~~~~

Set each enabled carrier's weight in proportion to its budget times the
square root of its power over its pulse energy,

``w_c ~ beta_c * sqrt(P_c / eps_c)``,

and scale the weights of each group to sum to one. Take ``P_c`` from the
carrier's power meter (``CAR_POWER``, see *Carrier combiner*, section
Power meters). Because a carrier's pulse energy is close to the sample rate
over its occupied bandwidth, ``P_c / eps_c`` is proportional to the
carrier's power times its bandwidth. Every carrier of a group then reaches
the same fraction of its own budget, and no carrier runs out of allowance
while the others still have room. Rewrite the weights after a change of a
carrier's power or budget. A new weight acts from the next peak record, and
the gate protects every carrier's budget in the meantime.

Pulse table
-----------

``sdf_pulse_table`` holds one table of ``2 * PULSE_SPAN`` entries of 16 bits
per carrier (256 entries by default) and serves both stages. Entry ``i`` of
carrier ``c`` is ``G_c[i]``, the pulse ``i / 4`` samples from its centre on
either side, in signed Q2.14, so 16384 is unity. A pulse normally has
``G_c[0] = 16384`` and fills the carrier's occupied band. A Kaiser-windowed
sinc (beta 6) whose main lobe matches the occupied bandwidth, windowed over
``+-(N - 1)`` samples, keeps 92% of its energy inside the band of a 20 MHz
carrier at the default span, against 76% at 64 samples. Narrower carriers
need a longer span (see *Verification plan*, section CFR study).

The table answers a request of type ``mem_req_t``, a write in the clock
where ``valid`` is high and a read in the clock after. The word address is
``{c[1:0], i[7:0]}`` at the default span. A write takes bits 15:0 of
``wdata`` and changes the entry for both stages at the end of its clock. A
read returns the entry sign-extended to 32 bits. An address at or above
``8 * PULSE_SPAN`` completes with ``error`` high, changes nothing and reads
zero. Reset does not clear the table, so you must load it before you enable
the stage.

Reset and soft reset
--------------------

``rst_n`` resets the allocator, the generators, the meters, the buckets and
the in-flight energies. The delay lines are not reset. The stage therefore
drives ``out`` to zero until a sample taken after reset reaches it, ``L``
clocks after reset is released, and ignores peak records and bucket inputs
that refer to samples from before the release.

While ``clear`` is asserted the stage takes zeros instead of ``in``,
ignores peak records, and holds the allocator, the generators, the meters,
the buckets, the in-flight energies and the peak pipeline at their reset
state. ``out``
is zero from the clock after ``clear`` is first asserted until the first
sample taken after its release, ``L`` clocks after the release. Peak
records that refer to samples taken during ``clear`` are ignored, and such
samples feed zero into the meters and buckets, which keep leaking. A peak record is
lost if ``clear`` is asserted in any clock from ``P`` to ``A``.

Implementation
--------------

The figures below are expectations for the RTL, taken from the present
design and its synthesis at 368.64 MHz, not measurements.

.. list-table:: Changes against the previous revision
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Previous revision
     - This revision
   * - Pulse span and length
     - 64 samples, generator busy 32 clocks
     - 128 samples, busy 64 clocks, eight generators per stage
   * - Pulse table
     - 4 x 32 entries in flip-flops, 32:1 read multiplexers
     - 4 x 256 entries, 2 entries per carrier and generator each clock
   * - Coefficient path, per carrier and stage
     - 9 multipliers (weight, rotation, energy)
     - 14 (adds the level factor, the scaled part and the sign test)
   * - Fit test, per carrier and stage
     - 4 shifted comparisons
     - 16 comparisons against ``(E_c * r**2) >> 8``
   * - Meters, per carrier and stage
     - ``P_c``, ``B_c``, ``F_c``
     - adds ``Q_c``, a minimum and the clamp of ``B_c``
   * - Peak detector
     - excess and split
     - adds the quarter offset, the ratio and the carry (one multiplier
       per component)
   * - Stage latency
     - 76 clocks
     - 96 clocks, so the branch latency grows by 40 clocks
   * - Stage bus
     - ``x``, ``x0``, carrier fields
     - adds ``xr`` and ``xr0`` (64 bits per clock each) through stage 0

The generators keep their 16 multipliers each, because a longer pulse
keeps each generator busy longer but does not add products per clock. In
the study of the *Verification plan*, section CFR study, no run at the
128-sample span found all eight generators busy, at thresholds from 6.6 to
8.2 dB. Its allocator does not model the guaranteed shares, so the peak
overload test must confirm the drop counts on the RTL.

The pulse table is the main cost. Served from flip-flops, its 128 read
ports per stage (eight generators, four carriers, two samples) become
256:1 multiplexers, about eight times the present ones. The alternative is
a copy of the table per generator in ``sdf_ram_1r1w`` register files, two
words of four carriers per clock, written together through the table
port. The products of the level factor and the scaled part each end in a
register, and every ``E_c * r**2`` is a sum of at most four signed, shifted
copies of ``E_c`` (two adder levels), registered before the comparison, so
no path is longer than those of the present gate.
The longer delay lines of the stage add register-file depth in the same
proportion as the latency.

Verification
------------

The RTL, the reference model and the tests below still implement the
previous revision of this document (64-sample pulses on the nearest sample,
power-of-two fractions, a single meter and no clamp, and the in-phase
split of the residual). The figures of this revision come from the
floating-point study in the *Verification plan*, section CFR study, whose
model differs from this document in three details. It chooses the level
step and the fraction from the same bucket values, rounds the raised-level
fraction down to a sixteenth before the fit, and clamps the bucket only
when a part is decided.

These tests are to be added with the RTL of this revision, each against
the reference model once it follows this document.

.. list-table:: Planned stage tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``quarter_placement``
     - Isolated peaks at every quarter offset in both slots and on
       carriers at -180, 0 and 180 MHz. The largest change of ``x`` lies
       on the sample nearest the interpolated point, and the phase of the
       cancellation there matches the peak's within 0.05 rad.
   * - ``level_steps``
     - Bucket fills on both sides of every step boundary, with peaks just
       below and above each raised level. The step, the part and the
       refusal strobe match the model.
   * - ``meter_and_clamp``
     - A carrier silent for 2\ :sup:`20` clocks, then a 10 dB power drop
       under dense peaks. ``B_c`` stays within the clamp in every clock,
       and the carrier's EVM over every 0.5 ms after the drop stays within
       its budget plus 0.3 points.
   * - ``carried_split``
     - Stage 0 with group 0 at a 1% budget and group 1 open. Stage 1 asks
       group 1 only for its share of each peak less what it cancelled in
       stage 0, and the sign test zeroes a group that cancelled more.
   * - ``table_window``
     - Writes and reads of all 256 entries of every carrier, the read
       latency, and errors at and above ``8 * PULSE_SPAN``.

The testbench in ``dv/tests/cfr`` compares both stages bit for bit against
a Python model written from this document, on every output field and every
event strobe. Most tests drive the peak records directly into the stages
through a test version of the peak detector, so that every peak position,
slot, group and excess is chosen by the test. ``detector_frames`` runs the
real peak detector and feeds its records to the model.

.. list-table:: Stage tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``table_access``
     - Writes, reads, sign extension and error responses of the pulse
       table.
   * - ``isolated_peaks``
     - One peak at every pulse length from 2 to 16, in both slots, with the
       table rewritten between peaks and one entry changed in the middle
       of a pulse. Every carrier's largest cancellation and the largest
       change of ``x`` land on the peak sample, and ``x`` changes there by
       the excess.
   * - ``dense_peaks``
     - More qualifying peaks of both groups than generators within one
       span, and a group reassignment with pulses in flight. Drops per
       group match the model, and no generator is granted twice within 32
       clocks.
   * - ``guaranteed_shares``
     - One group floods the stage while the other group's peaks take their
       guaranteed generators, with shares (6, 2), (3, 5), (0, 0) and (12, 7).
   * - ``saturation``
     - Excess near full scale with weights near two, so that the 18-bit
       and 16-bit clamps are reached.
   * - ``budget_step``
     - A carrier's power steps down 10 dB and another carrier is disabled
       in mid-frame, with dense overlapping pulses and stage 0 at the full
       budget. Every carrier's EVM stays within its budget plus 0.3 points
       before and after each change, the disabled carrier receives no
       cancellation, and some parts go in as fractions.
   * - ``small_fractions``
     - Excesses of a few LSB against a budget of ``0x0030``, so that most
       parts go in as fractions. Among them are coefficients with parts of
       -1, -3 and -9, which check the rounding toward zero.
   * - ``two_stage_overlap``
     - Both stages cancel the same peaks with the same pulses. The EVM of
       the summed cancellation stays within the budget plus 0.3 points,
       where checks of each stage's own pulses against its share would
       exceed the budget.
   * - ``clear_midstream``
     - Soft reset with pulses in flight and with peak records that refer
       to samples before it, then a restart. The output is zero over the
       stated clocks.
   * - ``detector_frames``
     - A four-carrier frame through both stages with the real peak
       detector. Every record points at the sample that owns its peak.
