CFR cancellation
================

Each branch has two CFR stages in series. A stage takes the composite from
the combiner or from the stage before it, finds its peaks with the peak
detector (see *CFR peak detection*), and subtracts band-limited cancellation
pulses from a delayed copy of the composite. The cancellation part of the
stage contains the pulse allocator, eight cancellation pulse generators, the
EVM budget gate, the per-carrier sums, the upconversion and the subtractor.
The per-branch pulse table holds the pulse shapes of both stages.

Every pulse is built per carrier. A peak's excess ``alpha_g`` of operator
group ``g`` is cancelled only in the carriers of group ``g``, each carrier
with its own pulse shape and at its own frequency, so the noise that a pulse
injects falls inside the carriers that pay for it.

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
     - ``cfr_bus_t`` with the composite and its side information
       (``main``), the raw composite (``raw``), the cancellation of the
       stages before this one (``cancel``) and the energy they charged on
       each peak (``charge``).
   * - ``out``
     - out
     - ``cfr_bus_t`` after this stage.
   * - ``peak_drop[g]``
     - out
     - One-clock strobe, a peak of group ``g`` found no generator.
   * - ``budget_refusal[c]``
     - out
     - One-clock strobe, the budget gate admitted less than the full
       pulse part of carrier ``c`` (a fraction or nothing).

Apart from ``x`` and ``x0`` (and ``cancel``), every field of ``in.main``
(``phase``, ``energy``, ``enable``, ``group``) leaves on ``out.main``
unchanged and with the same delay as ``x``, so the next stage sees the
phase words, energies and carrier state of the samples it receives.

``raw.x`` and ``raw.x0`` hold the composite and its group-0 part as they
entered stage 0, before any cancellation. Stage 0 takes its own ``in.main.x``
and ``in.main.x0`` as the raw composite and does not read ``in.raw``. A later
stage reads ``in.raw``. Every stage sends the raw composite of each sample
on ``out.raw`` with the same delay as ``x``. The peak detector uses it for
the group split (see *CFR peak detection*, section Group split).

``charge[c]`` is a 42-bit unsigned energy per carrier. In a clock that
holds the sample of a peak, it is the sum of the energies that the stages
before this one charged for carrier ``c`` on that peak, and in every other
clock it is zero. At most one peak falls on a clock, so the field is never
shared. A stage's own charge on a peak is the ``E_c >> 2r`` that its budget
gate admitted, and it is zero for a refused part, for a part that carries
no pulse and for a dropped or empty peak. Every stage but the last sends
``in.charge`` plus its own charge, saturated at 2\ :sup:`42` - 1, on
``out.charge`` with the same delay as ``x``. The last stage drives
``out.charge`` to zero. Stage 0 does not read ``in.charge``, and a later
stage counts it in its budget gate (see `EVM budget gate`_).

Latency
-------

A sample that enters the stage in clock ``u`` leaves in clock ``u + L``, with
the stage latency

``L = STAGE_LATENCY = PEAK_LATENCY + 38``

clocks (``sdf_cfr_stage_pkg::STAGE_LATENCY``, 76 clocks). ``L`` does not
depend on any setting. It is the latency from a
peak's sample at the stage input to the first sample of its pulse at the
subtractor, plus half of the pulse span, so the centre of every pulse lands
on the sample of its peak.

Every field of ``in`` travels through the same delay. The two long
segments of this delay, up to the peak record and from there to the
upconversion, are held in ``sdf_ram_1r1w`` register files, and the short
segments near the subtractor in flip-flops.

Samples and slots are numbered as in *CFR peak detection*, section Ports,
counting clocks at the stage input. A peak record that leaves the peak
detector in clock ``P`` with slot ``s`` refers to the peak sample
``n_k = 2 * (P - PEAK_LATENCY) + s``. Its
clocks in the stage are named as follows.

.. list-table:: Clocks of one peak
   :header-rows: 1
   :widths: 30 70

   * - Clock
     - Event
   * - ``P``
     - The peak record is valid. The stage picks each carrier's group,
       enable bit and phase word of the peak sample.
   * - ``P + 7``
     - The coefficients are known. An empty peak leaves the pipeline, and a
       peak whose pulses are all in the other group passes to that group
       (see `Pulse allocator`_).
   * - ``P + 11``
     - The allocator decides.
   * - ``A = P + 12``
     - The grant (or ``peak_drop``) is valid and the budget gate decides
       every carrier's part.
   * - ``A + 1``
     - ``budget_refusal`` is valid. The generator runs its first count.

Coefficients
------------

For every valid record the stage forms one coefficient per carrier ``c``:

``gamma_c = alpha_g * w_c * conj(e^(j theta_c))``

where ``g`` is the carrier's group bit, ``w_c`` its CFR weight and
``theta_c`` its phase word, all taken from the peak sample (phase word
``phase[c][s]`` of the clock that entered the stage ``PEAK_LATENCY`` clocks
before the record). The weight is read in clock ``P + 1``. With ``>>`` an
arithmetic shift (floor), ``sat18`` a clamp to the signed 18-bit range and
``cos``, ``sin`` the outputs of ``sdf_sincos`` for ``theta_c``
(see *Carrier combiner*, section Sine and cosine generator)::

   v_i = sat18((alpha_g.i * w_c + 2**14) >> 15)
   v_q = sat18((alpha_g.q * w_c + 2**14) >> 15)
   gamma_c.i = sat18((v_i * cos + v_q * sin + 2**14) >> 15)
   gamma_c.q = sat18((v_q * cos - v_i * sin + 2**14) >> 15)

``alpha`` has the scale of the composite samples. Set the weights of the
enabled carriers of a group to sum to one (32768), so that the pulses of the
group add up to ``alpha_g`` at the peak sample.

Pulse allocator
---------------

The allocator keeps the busy state and owner group of the eight generators.
The guaranteed shares are clamped to the generators, group 0 first:
``q_0 = min(G_0, 8)`` and ``q_1 = min(G_1, 8 - q_0)``, where ``G_g`` is
``stage_cfg.guaranteed[g]``. If the programmed shares sum past eight, group 1
loses the excess. A group's unused share is ``max(q_g - b_g, 0)``,
where ``b_g`` counts the busy generators that group ``g`` owns.

The part of carrier ``c`` *carries a pulse* when the carrier's ``enable``
bit at the peak sample is high and ``|gamma_c.i| >= 2`` or ``|gamma_c.q| >=
2``. A part of at most one LSB in both components is treated like a zero
part, because with table entries below 1.5 (24,576) its pulse changes each
component of the carrier's cancellation by at most one LSB. A peak is
*empty* when none of its parts carries a pulse. The stage removes an
empty peak in clock ``P + 7``, before it reaches the allocator. It takes no
generator, is not dropped, asserts neither strobe and changes no state of
the allocator or the budget gate. This keeps peaks whose excess rounds to
one LSB or less (an excess of (2, 2) with a CFR weight of 0x2000, for
example) from holding every generator of their group. A peak whose parts
the budget gate refuses is not empty and holds its generator.

The part of a carrier belongs to the group of the carrier's group bit at
the peak sample. If no part of the owner group ``o`` carries a pulse while a
part of the other group does, the peak is handed to the other group in
clock ``P + 7``. That group is then the peak's owner group for the
allocator and for ``peak_drop``. This keeps a stream of peaks whose owner
group's parts are one LSB from holding the owner group's generators for
pulses of the other group only.

In clock ``P + 11`` the owner group ``o`` of a peak that is not empty may
take a generator if the number of free generators is larger than the unused
share of the other group. It then takes the lowest-numbered free generator
and owns it. Otherwise the peak is dropped and ``peak_drop[o]`` is
asserted in clock ``A``. A dropped peak stays in the signal for the next
stage.

A generator granted in clock ``A`` for a peak in slot ``s`` is busy in clocks
``A`` to ``A + 30 + s`` and can be granted again from clock ``A + 32 + s``.
Its last pulse sample leaves the generator in clock ``A + 32 + s``, and
the next peak's first sample follows in the clock after. The allocator never
grants a busy generator. The stage checks this, and that a generator
granted in clock ``A`` is not granted again before clock ``A + 32``, with
concurrent assertions.

Pulse generators
----------------

A generator granted in clock ``A`` runs counts ``j = 0`` to ``31 + s`` in
clocks ``A + 1`` to ``A + 32 + s``. Count ``j`` covers the two samples at
offsets ``d = 2 j + m - 32 - s`` from the peak sample, for slot ``m`` of the
clock. A peak in slot 0 thus spans offsets -32 to +31 and a peak in slot 1
offsets -33 to +32. The pulse of carrier ``c`` is

``g_c(d) = T_c[|d|]`` for ``|d| <= 31``, and 0 otherwise,

where ``T_c[k]`` is entry ``k`` of the carrier's pulse table, read in clock
``A + 2 + j``. The generator's contribution to carrier ``c`` at offset ``d``
is the full product ``gamma_c * g_c(d)``, with 34-bit real and imaginary
parts. ``gamma_c`` is the coefficient that the EVM budget gate lets through,
which can be a fraction of the one above. A refused part and a part that
carries no pulse have ``gamma_c = 0``.

The pulse table is read in every count, so a table write takes effect on
pulses in flight from the next count on. To avoid a pulse built from two
tables, write the table while the peak detector is off (see *CFR peak
detection*, section Settings).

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

The gate keeps, per carrier and stage, two leaky buckets that leak at the
same rate, ``lambda = stage_cfg.leak_shift``. ``P_c`` accumulates the
carrier's energy and ``B_c`` the measured energy of the cancellation that the
carrier receives. Both are 48-bit unsigned registers that saturate at
2\ :sup:`48` - 1. A sample entering in clock ``u`` feeds both in clock
``u + TAP``, with ``TAP = PEAK_LATENCY + 37``::

   P_c <= sat48(P_c - (P_c >> lambda) + e_c(u))
   B_c <= max(sat48(B_c - (B_c >> lambda) + m_c(u)), H_c)

In clocks without a sample to feed, ``e_c`` and ``m_c`` are zero and both
still leak. ``H_c`` is the hold level defined below.

``e_c(u)`` is ``in.main.energy[c]`` of clock ``u``, which holds a quarter
of the energy of the carrier's two samples (see *Carrier combiner*,
section Sums and output). The allowance below makes up for that factor. ``m_c(u)`` is the
energy of the cancellation ``t_c`` over both samples of clock ``u``,
``sum(t.i**2 + t.q**2)``. In stage 0, ``t_c = c_c``. In a later stage,
``t_c = in.cancel[c] + c_c`` without saturation, the total that the carrier
receives from all stages up to this one.

A third register, the fast meter ``Q_c``, sums the carrier's energy like
``P_c`` but with a shorter leak. It is fed in the same clock as ``P_c`` and
saturates in the same way::

   Q_c <= sat48(Q_c - (Q_c >> lambda_f) + e_c(u))

with ``lambda_f = lambda - 2`` when ``lambda >= 2`` and ``lambda_f = 0``
otherwise. Both meters are compared on the scale of ``P_c`` in a register
that is loaded in every clock::

   M_c <= min(P_c, Q_c * 2**(lambda - lambda_f))

The product is formed exactly in 50 bits, and ``M_c`` always fits 48 bits
because it is at most ``P_c``. After a drop in power ``M_c`` falls with the
fast meter's time constant, and after a rise it follows ``P_c``.

A fourth register ``F_c`` holds the predicted energy still in flight. The
predicted energy of the part of carrier ``c`` is::

   E_c = ((gamma_c.i**2 + gamma_c.q**2) * eps_c) >> 10

A part admitted in clock ``A`` is part of ``F_c`` in clocks ``A + 1`` to
``A + 42``, by which time its last sample has been measured into ``B_c``.

In a later stage ``F_c`` also holds the charges of the earlier stages. The
``in.charge[c]`` of the input clock ``u`` is part of ``F_c`` in clocks ``u +
PEAK_LATENCY - 4`` to ``u + PEAK_LATENCY + 54``. The earlier pulse on that
peak spans input clocks ``u - 16`` to ``u + 16``. A peak of this stage whose
sample lies in any of those clocks is decided in clock ``u + PEAK_LATENCY -
4`` or later, so the stage decides with the earlier stages' charge for the
same peak already counted in every alignment of the two peaks. The last
sample of the earlier pulse has been measured into ``B_c`` by the end of the
window. ``F_c`` stays below 2\ :sup:`48` without saturation.

The allowance is ``Z_c = min(2**48 - 1, (M_c * k_c) >> 30)`` with
``k_c = (beta_c**2 * f) >> 16``, where ``beta_c`` is the EVM budget and
``f`` the stage's share, ``stage_cfg.budget_share`` in stage 0 and 65536
(one) in later stages. ``Z_c`` in clock ``A`` uses ``M_c`` and ``k_c``
of clock ``A - 3``, so ``M_c`` is formed from ``P_c`` and ``Q_c`` of clock
``A - 4``. ``k_c`` in a clock uses the settings of three clocks earlier.

The bucket is held just below the allowance. The hold level is a register
loaded in every clock from the allowance and ``lambda`` of that clock::

   H_c <= Z_c - (Z_c >> h),   h = max(3, lambda - 8)

so the bucket in clock ``t + 1`` is at least ``H_c`` of clock ``t``, which
comes from ``Z_c`` of clock ``t - 1``. The allowance holds about
2\ :sup:`lambda` clocks of the carrier's budget, so a carrier can keep at
most an eighth of its allowance unspent, and never more than about 256
clocks of its budget. The registers before ``Z_c`` in its pipeline are not
reset, so ``Z_c`` is held at zero in the three clocks that follow a clock
with ``clear`` asserted or ``rst_n`` low. ``H_c`` is zero in a clock that
follows a clock with ``clear`` asserted or ``rst_n`` low.

In clock ``A`` the gate tries the part of carrier ``c`` of a granted peak at
the full size and at a half, a quarter and an eighth of it. For the shift
``r`` from 0 to 3 it charges ``E_c >> 2r`` and tests

``B_c(A - 1) + (E_c >> 2r) + F_c(A) <= Z_c(A)``

where ``B_c(A - 1)`` is the bucket's value one clock earlier. The smallest
``r`` that passes is admitted. The generator then gets ``gamma_c`` divided by
``2**r``, with the real and imaginary parts each rounded toward zero::

   gamma_c.i <= sign(gamma_c.i) * (|gamma_c.i| >> r)
   gamma_c.q <= sign(gamma_c.q) * (|gamma_c.q| >> r)

and ``E_c >> 2r`` enters ``F_c``. Rounding toward zero keeps the charge at
or above the predicted energy of the coefficient that goes in, because
``|gamma_c|**2`` falls by at least ``4**r``. For example, ``gamma_c = (-9,
-3)`` with ``eps_c = 7680`` has ``E_c = 675``. At ``r = 2`` the generator
gets ``(-2, 0)`` and ``F_c`` is charged 42, where ``(-2, 0)`` alone
predicts 30. A floor shift would give ``(-3, -1)``, which predicts 75 and
would exceed the charge.

If no shift passes, ``gamma_c`` is set to zero. ``budget_refusal[c]`` is
asserted in clock ``A + 1`` whenever less than the full part goes in, so it
counts the fractions as well as the parts set to zero. Whether a part
carries a pulse (see `Pulse allocator`_) is tested first. A part that
carries no pulse is neither admitted nor refused, and it adds nothing to
``F_c`` or to the charge. A dropped peak does not reach the gate.

The fractions matter for the largest peaks. A carrier that runs near its
allowance has little room left when a large peak arrives, and a part that
does not fit whole still cancels a half, a quarter or an eighth of its
excess instead of none.

The measured energy charges the coherent overlap of pulses that a sum of
per-pulse energies would miss, and the prediction charges the pulses that
have been admitted but not yet measured.

The hold level and the fast meter together limit the allowance that a
quiet carrier can save. Without them, a carrier that receives no
cancellation for a long time empties its bucket while ``P_c`` keeps its
allowance. If its power then drops, ``P_c`` follows the old power for about
2\ :sup:`lambda` clocks and the carrier can spend a whole allowance of the
old power at once. The hold level keeps the bucket within an eighth of the
allowance, and the fast meter pulls the allowance down to the new power
within about 2\ :sup:`lambda_f` clocks, well before the held bucket has
leaked, so no further cancellation is admitted until the bucket has leaked
below the new allowance. The allowance and the hold level both come from
``M_c``, so what a carrier can save follows the fast meter. What it saved
before the drop is at most an eighth of the old allowance and at most 256
clocks of the old budget.

Stage 0 checks its own cancellation against its share ``f =
stage_cfg.budget_share``. Every later stage measures the total cancellation
of the carrier, its own and that of the stages before it, and checks it
against the full budget (``budget_share`` is ignored), because two stages
can cancel the same peak. With the first threshold above the second, the
second stage finds what is left of a peak at the same position and cancels
it with a pulse of the same phase and shape, so the two pulses add in
amplitude. If each stage checked only its own pulses against
its own share, two pulses charged at 0.2\ :sup:`2` each would put 0.4\
:sup:`2` into the carrier and its EVM would pass the budget unnoticed.
Measuring the sum charges that coherent addition.

The earlier stage's pulse on a peak of input clock ``u`` reaches a later
stage's bucket in clocks ``u + PEAK_LATENCY + 21`` to ``u + PEAK_LATENCY +
53``, mostly after the later stage has decided on the same peak. The
carried charge covers the pulse from the earliest such decision until its
last sample has been measured, so a later stage spends only what the
earlier stages have left of its allowance. The cross term of the two
pulses is not predicted. It is charged when the pulses reach the bucket,
and the limits below include it.

Limits after a power drop
~~~~~~~~~~~~~~~~~~~~~~~~~

Every carrier's EVM must stay within its budget plus 0.3 percentage points
over every 0.5 ms slot (184,320 clocks). For a budget of ``b`` percent this
is a multiple of at most ``1 + 0.3 / b`` of the budget, which is 1.12 at
2.5%, 1.06 at 5% and 1.03 at 10%. The worst case is a carrier that was
quiet until its power drops and then spends every admitted unit at once.
The figures below come from a clock-by-clock run of that case
(``make cfr-study CFR_STUDY_PART=credit``) and are multiples of
``beta_c``.

For one stage and a drop by a power ratio ``D``, the cancellation energy
over a window of ``W`` clocks that starts at the drop is at most about what
the carrier saved, plus the steady rate of the new allowance once the
bucket has leaked below it. With ``S = min(2**lambda / 8, 256)`` clocks of
saved budget, the EVM over the window is then at most about

``beta_c * sqrt(f) * sqrt((D * S + max(0, W - 2**lambda * ln D)) / W)``

as long as ``2**(lambda - lambda_f) * (1 - 1 / D)`` is at least one, which
with ``lambda`` of 2 or more covers every drop of more than 1.25 dB. The
saved budget is bounded in clocks because a burst of ``D * S`` clocks of
the new budget must fit into one slot.

With both stages, stage 1 decides with stage 0's charge on the same peak
wherever the stage 1 peak lies within stage 0's pulse. Their saved
allowances on one peak are then bounded by stage 1's, but the two pulses
on that peak add in amplitude, which the charges do not predict. A stage 1
peak more than 16 clocks before stage 0's peak is decided before the charge
counts, and one more than 76 clocks before it is decided even before stage
0 decides. Both stages can then spend their saved allowance, ``(1 + f) *
S`` clocks of saved budget together, on two peaks whose pulses add in
power.

The run covers both cases, stage 1 with the charge and pulses that add in
amplitude, and stage 1 without the charge and pulses that add in power. It
leaves out the partial cross term of a stage 1 peak 17 to 32 clocks before
stage 0's peak, whose pulse overlaps stage 0's in part. The next table
gives the worse of the two cases in each entry, as the worst EVM over the
slot that starts at the drop, over stage 0 shares of 0.25, 0.5, 0.8 and 1
and with the same ``lambda`` in both stages. The case without the charge
is the worse only at ``lambda = 16`` after drops of 3 and 6 dB, by 0.001.
A slot that starts earlier holds less cancellation and more carrier
energy.

.. list-table:: Both stages, worst EVM over a 0.5 ms slot after a drop
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - ``lambda``
     - 3 dB
     - 6 dB
     - 10 dB
     - 13 dB
     - 17 dB
     - 20 dB
   * - 8
     - 1.017
     - 1.017
     - 1.018
     - 1.020
     - 1.028
     - 1.041
   * - 10
     - 1.004
     - 1.004
     - 1.005
     - 1.011
     - 1.034
     - 1.072
   * - 11
     - 1.001
     - 1.000
     - 1.004
     - 1.015
     - 1.055
     - 1.122
   * - 12
     - 0.996
     - 0.991
     - 0.990
     - 0.997
     - 1.033
     - 1.098
   * - 13
     - 0.988
     - 0.975
     - 0.963
     - 0.963
     - 0.989
     - 1.050
   * - 14
     - 0.973
     - 0.943
     - 0.908
     - 0.891
     - 0.897
     - 0.947
   * - 15
     - 0.941
     - 0.875
     - 0.787
     - 0.726
     - 0.676
     - 0.698
   * - 16
     - 0.876
     - 0.722
     - 0.459
     - 0.248
     - 0.392
     - 0.554

At a 2.5% budget the requirement holds in this worst case over every 0.5 ms
slot for drops up to 20 dB at every ``lambda`` of the table except 11,
where it holds up to 17 dB. After a 20 dB drop it holds for budgets up to
4.1% at ``lambda = 10`` (1.072), up to 3.0% at 12 (1.098) and for every
budget at 14 (0.947). Over a window of one time constant (2\ :sup:`lambda`
clocks) the two stages can still reach 2.15 times the budget after a 10 dB
drop at ``lambda = 8`` and 0.59 times at 14, so the limit is given per
slot only.

The table assumes that every admitted unit costs what the gate predicts.
Overlapping pulses of neighbouring peaks in one stage can add in amplitude
too, and the bucket measures that only up to 42 clocks later, so a dense
stream of peaks right after a drop spends more than the table shows. The
bound of 256 clocks leaves room for such a stream at ``lambda = 14``. At 11
and 13 the table leaves less margin than the stream needs. The requirement
is shown by test only at a 2.5% budget with a stage 0 share of 0.5, at
``lambda`` of 10 and 14 with both stages on the same peak samples, and at
12 with every stage 1 peak in the clock before stage 0's (see
`Verification`_). The hardware does not limit ``lambda``, and you should
set it to 14.

PAPR within the budgets
~~~~~~~~~~~~~~~~~~~~~~~

The float model of the two stages gives the PAPR of the next table on plan
``mixed`` (40 symbols) with every budget at 2.5%. The PAPR within the
budgets is the lowest PAPR at thresholds of 7.5 to 8.4 dB whose worst EVM
is at most 2.8%. The float model leaves out the carried charge, which
lowers the room of stage 1 further, so the figures understate the PAPR of
the hardware. They are one more reason to use ``lambda = 14``, as the NR
tests do.

.. list-table:: PAPR on plan ``mixed`` in the float model
   :header-rows: 1
   :widths: 10 16 22 30 22

   * - ``lambda``
     - Saved budget
     - PAPR within the budgets
     - At thresholds of 7.5 dB, PAPR and EVMs
     - Make target
   * - 14
     - 256 clocks
     - 8.60 dB (thresholds 8.4 dB)
     - 8.89 dB, 2.12, 1.81, 2.04, 2.09%
     - ``make cfr-study CFR_STUDY_PART=hold``
   * - 10
     - 128 clocks (an eighth of the allowance)
     - 8.80 dB (thresholds 8.4 dB)
     - 9.01 dB, 1.87, 1.59, 1.79, 1.85%
     - ``make cfr-study``, parts ``leak10`` and ``leak10extra``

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
     - ``eps_c``, the energy of the carrier's pulse, ``round(1024 * sum over
       d from -31 to 31 of (g_c(d) / 16384)**2)``.
   * - ``stage_cfg.budget_share``
     - unsigned Q0.16
     - ``f`` of stage 0 (``0x8000`` is one half). Stage 1 ignores it.
   * - ``stage_cfg.leak_shift``
     - 0 to 31
     - ``lambda``, which also sets the fast meter's ``lambda_f`` and the
       hold shift ``h``. Values from 16 up can saturate the buckets at
       full-scale power.
   * - ``stage_cfg.guaranteed[g]``
     - 0 to 15
     - ``G_g``, generators guaranteed to group ``g``.
   * - ``stage_cfg.threshold``, ``stage_cfg.pulse_len``
     - see *CFR peak detection*
     - Used by the peak detector only.

A change of ``evm_budget`` or ``budget_share`` reaches the gate 6 clocks
later. Every other field acts in the clock given above.

Pulse table
-----------

``sdf_pulse_table`` holds 4 carriers by 32 entries of 16 bits in flip-flops
and drives the whole table to both stages. Entry ``k`` of carrier ``c`` is
``T_c[k]``, the pulse at offsets ``+k`` and ``-k``, in signed Q2.14, so
16384 is unity. A pulse normally has ``T_c[0] = 16384`` and fills the
carrier's occupied band.

The table answers a request of type ``mem_req_t`` in the clock where
``valid`` is high (``ready = valid``). The word address is ``{c[1:0],
k[4:0]}``. A write takes bits 15:0 of ``wdata`` and changes the entry at the
end of that clock. A read returns the entry sign-extended to 32 bits, the
value before a write in the same clock. An address of 128 or more completes
with ``error`` high, changes nothing and reads zero. Reset does not clear the
table, so you must load it before you enable the stage.

Reset and soft reset
--------------------

``rst_n`` resets the allocator, the generators, the buckets, the meters
(``P_c``, ``Q_c``, ``M_c``), the allowance and hold registers (see `EVM
budget gate`_ for the three clocks after reset) and the in-flight energies.
The delay lines are not reset. The stage therefore drives ``out`` to zero
until a sample taken after reset reaches it, ``L`` clocks after reset is
released, and ignores peak records, bucket inputs and carried charges that
refer to samples from before the release.

While ``clear`` is asserted the stage takes zeros instead of ``in``,
ignores peak records, and holds the allocator, the generators, the buckets,
the meters, the hold levels, the in-flight energies and the peak pipeline
at their reset state. ``out`` is zero from the clock after ``clear`` is
first asserted until the first sample taken after its release, ``L`` clocks
after the release. Peak records that refer to samples taken during
``clear`` are ignored, and such samples feed zero into the buckets and
meters, which keep leaking. A peak record is lost if ``clear`` is asserted
in any clock from ``P`` to ``A``. The carried
charge of input clock ``u`` is part of ``F_c`` in a clock ``t`` of its
window only if ``clear`` was low in every clock from ``u`` to ``t - 1``, so
``F_c`` never gives back a charge that it did not take. ``out.charge`` is
zero whenever ``out`` is.

Verification
------------

The testbench in ``dv/tests/cfr`` compares both stages bit for bit against
a Python model written from this document, on every output field and every
event strobe. Most tests drive the peak records directly into the stages
through a test version of the peak detector, so that every peak position,
slot, group and excess is chosen by the test. ``detector_frames`` and
``refused_group_split`` run the real peak detector and feed its records to
the model. Run the tests with ``make test TEST_ARGS=dv/tests/cfr``.

The EVM of a carrier in these tests is ``sqrt(sum |t_c|**2 / sum |s_c|**2)``
over the clocks of the window, where ``t_c`` is the carrier's baseband
cancellation on ``out.cancel[c]`` of stage 1 and ``s_c`` is the carrier's
own baseband signal of the same input clocks. The four carriers are
band-limited noise at -180, -60, +50 and +170 MHz with bandwidths of 40, 20,
40 and 20 MHz, an rms of 1500, groups 0, 0, 1 and 1, budgets of ``0x0666``
and pulse tables fitted to their bands. In the slot tests carriers 1 and 3
drop by 10 and 20 dB after ``4 * 2**lambda`` clocks without peaks. Every
local maximum of the composite above 1.5 times its rms after the drop, at
least 4 samples from the last, is then a peak in both stages with the
excess above that level.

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
       group match the model, and a generator granted in clock ``A`` is not
       granted again before clock ``A + 32``.
   * - ``guaranteed_shares``
     - One group floods the stage while the other group's peaks take their
       guaranteed generators, with shares (6, 2), (3, 5), (0, 0) and (12, 7).
   * - ``saturation``
     - Excess near full scale with weights near two, so that the 18-bit
       and 16-bit clamps are reached.
   * - ``budget_step``
     - A carrier's power steps down 10 dB and another carrier is disabled
       in mid-frame, with dense overlapping pulses, ``lambda = 10`` and
       stage 0 at the full budget. Every carrier's EVM stays within its
       budget plus 0.3 points before and after each change, the disabled
       carrier receives no cancellation, and some parts go in as
       fractions.
   * - ``small_fractions``
     - Excesses of a few LSB against a budget of ``0x0030``, so that most
       parts go in as fractions. Among them are coefficients with parts of
       -1, -3 and -9, which check the rounding toward zero.
   * - ``two_stage_overlap``
     - Both stages cancel the same peaks with the same pulses. The EVM of
       the summed cancellation stays within the budget plus 0.3 points.
   * - ``clear_midstream``
     - Soft reset with pulses in flight and with peak records that refer
       to samples before it, then a restart. The output is zero over the
       stated clocks.
   * - ``detector_frames``
     - A four-carrier frame through both stages with the real peak
       detector. Every record points at the sample that owns its peak.
   * - ``empty_peaks``
     - A stream of peaks whose coefficients all round to zero, mixed with
       real peaks of the same group that need every generator of the
       group. No empty peak is granted or dropped, and the real peaks are
       granted and cancelled exactly as in a run without the empty ones.
   * - ``faint_peaks``
     - The case of ``empty_peaks`` with peaks whose parts are all one LSB
       (an excess of (2, 2) with a weight of 0x2000) in place of the empty
       ones.
   * - ``faint_owner_peaks``
     - Real group 0 peaks with a peak of excess (4, 0) in each group between
       them, owned by group 0, whose three carriers have weights of
       0x2AAB, while the one group 1 carrier has 0x8000. Every such peak
       goes to group 1, no group 0 peak is dropped, and the group 0
       carriers are cancelled exactly as without those peaks.
   * - ``slot_after_drop_leak10``, ``slot_after_drop_leak14``
     - Two carriers that were quiet drop by 10 and 20 dB, and dense peaks
       follow in both stages, with stage 0 at a share of one half, at
       ``lambda = 10`` and at ``lambda = 14``. Every carrier's EVM over the
       0.5 ms slot that starts at the drop stays within its budget plus 0.3
       points.
   * - ``slot_after_drop_earlier_leak12``
     - The slot case at ``lambda = 12``, with every stage 1 peak on the
       last sample of the clock before stage 0's peak, so that the stage 1
       peak of a stage 0 peak in slot 0 lies one sample earlier across a
       clock boundary.
   * - ``charge_alignments``
     - Pairs of peaks at ``lambda = 8`` with steady carrier energies, one
       in stage 0 and one in stage 1 at -76, -17, -16, -1, 0 and +15 clocks
       from it. The part of carrier 0 is 0.6 of stage 1's room and fits
       stage 0's share of 0.75 whole. Stage 0 admits it whole every time,
       and stage 1 refuses the full part exactly when its peak lies under
       stage 0's pulse (-16 to +15).
   * - ``credit_after_drop``
     - A carrier that was quiet at full power drops 10 dB at
       ``lambda = 10``, and peaks at 1.5 times the rms follow in stage 0.
       The carrier receives no cancellation before the drop, the gate
       refuses some of its parts, and every carrier's EVM over the
       11 * 2\ :sup:`lambda` clocks after the drop stays within its budget
       plus 0.3 points.
   * - ``credit_after_drop_two_stages``
     - The case of ``credit_after_drop`` with stage 0 at a share of one
       half and stage 1 cancelling the same peaks.
   * - ``refused_group_split``
     - Coherent peaks on noise through both stages with the real peak
       detector, group 0 at a budget of ``0x0020`` and group 1 at
       ``0xFFFF``. Group 0 is refused on every peak and receives no
       cancellation, group 1 is never refused, and the cancellation of
       group 1 stays within its own share of each peak.
   * - ``leak_extremes``
     - ``lambda`` of 0, 1, 2 and 31 with a power rise and a drop under
       dense peaks, bit-true against the model.
   * - ``power_steps``
     - A rise of 10 dB and drops of 3, 13 and 20 dB on quiet carriers at
       ``lambda = 8``, then dense peaks, bit-true against the model.
   * - ``meter_saturation``
     - Full-scale energy for 2\ :sup:`16` clocks at ``lambda = 31``, which
       saturates both meters, then peaks, bit-true against the model.

The model itself is checked without the RTL in ``test_cfr_model.py`` on
the worked examples of this document (the group split of *CFR peak
detection* and the charge of ``(-9, -3)``), on the parts of the split
against the excess, on the meters and the hold after a 10 dB drop, on the
allowance after a clear and on the cases of ``test_cfr_gate.py``.
