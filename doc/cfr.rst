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
   * - ``spill_table``, ``spill_stale``
     - in
     - The branch's spill table and the marks of stale entries, see
       `Spill between carriers`_.
   * - ``in``
     - in
     - ``cfr_bus_t`` with the composite and its side information
       (``main``), the raw composite (``raw``), the cancellation of the
       stages before this one (``cancel``), the energy they charged on
       each peak (``charge``) and the spill they put into each carrier's
       band on each peak (``spill``).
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
gate admitted plus the spill ``X_c`` that the peak's other parts put into
carrier ``c`` (see `Spill between carriers`_). The first term is zero for a
refused part, for a part that carries no pulse and for a dropped or empty
peak. Every stage but the last sends
``in.charge`` plus its own charge, saturated at 2\ :sup:`42` - 1, on
``out.charge`` with the same delay as ``x``. The last stage drives
``out.charge`` to zero. Stage 0 does not read ``in.charge``, and a later
stage counts it in its budget gate (see `EVM budget gate`_).

``spill[c]`` is a 42-bit unsigned energy per carrier with the same timing.
In a clock that holds the sample of a peak, it is the sum of the spill
``X_c`` that the stages before this one put into carrier ``c`` on that peak,
and in every other clock it is zero. Every stage but the last sends
``in.spill`` plus its own ``X_c``, saturated at 2\ :sup:`42` - 1, on
``out.spill`` with the same delay as ``x``. The last stage drives
``out.spill`` to zero. Stage 0 does not read ``in.spill``, and a later
stage feeds it into its buckets, because no stage ever measures the spill.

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
   * - ``A + 3``
     - The spill that the admitted parts put into other carriers enters
       their buckets (see `Spill between carriers`_).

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

The gate keeps, per carrier and stage, two leaky buckets with the leak
shift ``lambda = stage_cfg.leak_shift``. ``P_c`` accumulates the
carrier's energy and ``B_c`` the measured energy of the cancellation that the
carrier receives. Both are 48-bit unsigned registers that saturate at
2\ :sup:`48` - 1. A sample entering in clock ``u`` feeds both in clock
``u + TAP``, with ``TAP = PEAK_LATENCY + 37``::

   P_c <= sat48(P_c - leak(P_c, lambda) + e_c(u))
   B_c <= max(sat48(B_c - leak(base_c, lambda) + m_c(u) + s_c(u) + x_c), H_c)

In clocks without a sample to feed, ``e_c``, ``m_c`` and ``s_c`` are zero
and both buckets still leak. ``base_c`` is the bucket's leak base and
``H_c`` the hold level, both defined below. The sum of ``B_c`` is formed
with its sign, and a negative sum gives the hold level.
``s_c(u)`` is ``in.spill[c]`` of clock ``u`` in a later stage and zero in
stage 0. ``x_c`` is the spill that this stage's own decisions put into the
carrier, which enters in the clock given in `Spill between carriers`_
whether or not a sample is fed in that clock.

``e_c(u)`` is ``in.main.energy[c]`` of clock ``u``, which holds a quarter
of the energy of the carrier's two samples (see *Carrier combiner*,
section Sums and output). The allowance below makes up for that factor. ``m_c(u)`` is the
energy of the cancellation ``t_c`` over both samples of clock ``u``,
``sum(t.i**2 + t.q**2)``. In stage 0, ``t_c = c_c``. In a later stage,
``t_c = in.cancel[c] + c_c`` without saturation, the total that the carrier
receives from all stages up to this one.

Each meter of the gate (``P_c`` and ``B_c`` above, ``Q_c`` and ``K_c``
below) leaks by ``leak(V, s)`` of a value ``V`` at a shift ``s``. It keeps
a 31-bit remainder ``rho`` and a carry bit ``kappa`` for this, both loaded
in every clock::

   leak(V, s) = (V >> s) + kappa
   w          = (rho mod 2**s) + (V mod 2**s)
   kappa     <= w >> s
   rho       <= w mod 2**s

The bits that the shift drops are added up in ``rho`` and leave through
``kappa`` one clock later. In a clock in which the meter is zero,
``kappa`` is left out of the leak, and ``rho`` and ``kappa`` are loaded
as usual. ``P_c``, ``Q_c`` and ``K_c`` also leave it out at ``s = 0``,
where a carry left from a longer shift could take them below zero. Over any run of clocks in which the meter is not zero, the
leaks add up to the sum of ``V / 2**s`` within two units, also where
``V`` stays below 2\ :sup:`s`. A plain shift would leak nothing there.
``P_c``, ``Q_c`` and ``K_c`` leak their own values.

A third register, the fast meter ``Q_c``, sums the carrier's energy like
``P_c`` but with a shorter leak. It is fed in the same clock as ``P_c`` and
saturates in the same way::

   Q_c <= sat48(Q_c - leak(Q_c, lambda_f) + e_c(u))

with ``lambda_f = lambda - 2`` when ``lambda >= 2`` and ``lambda_f = 0``
otherwise. Both meters are compared on the scale of ``P_c`` in a register
that is loaded in every clock, the fast meter with a margin of a quarter::

   S_c  = Q_c * 2**(lambda - lambda_f)
   M_c <= min(P_c, S_c + (S_c >> 2))

The sum is formed exactly in 51 bits, and ``M_c`` always fits 48 bits
because it is at most ``P_c``. ``M_c`` equals ``P_c`` while the scaled fast
meter stays above 0.8 of ``P_c``. After a drop of more than about 2 dB
(a power ratio of 1.57) ``M_c`` falls with the fast meter's time constant,
settles near 1.25 times the new power and follows ``P_c`` down from there.
After a rise it follows ``P_c``. At steady power it leaves ``P_c`` in the
deeper dips of the fast meter, more often at a short leak and on a narrow
carrier. ``M_c`` sets the leak cap ``U_c`` below.

The spend meter ``K_c`` sums the same input as ``B_c`` with the fast
meter's leak and without a hold::

   K_c <= sat48(K_c - leak(K_c, lambda_f) + m_c(u) + s_c(u) + x_c)

It holds about the cancellation of the last 2\ :sup:`lambda_f` clocks. A
carrier that receives cancellation at its full budget rate has ``K_c`` near
a quarter of its allowance. Over 2\ :sup:`lambda + 2` clocks without
cancellation ``K_c`` falls to less than e\ :sup:`-16` of its value.

The register ``F_c`` holds the predicted energy still in flight. The
predicted energy of the part of carrier ``c`` is::

   E_c = ((gamma_c.i**2 + gamma_c.q**2) * eps_c) >> 10

A part admitted in clock ``A`` is part of ``F_c`` in clocks ``A + 1`` to
``A + 42``, by which time its last sample has been measured into ``B_c``.

In a later stage ``F_c`` also holds the charges of the earlier stages. The
``in.charge[c]`` of the input clock ``u`` is part of ``F_c`` in clocks ``u +
PEAK_LATENCY - 20`` to ``u + PEAK_LATENCY + 54``. The earlier pulse on that
peak spans input clocks ``u - 16`` to ``u + 16``. A peak of this stage whose
pulse overlaps it has its sample in clocks ``u - 32`` to ``u + 32`` and is
decided in clock ``u + PEAK_LATENCY - 20`` or later, so the stage decides
with the earlier stages' charge already counted wherever the two pulses
overlap, in full or in part. The last sample of the earlier pulse has been
measured into ``B_c`` by the end of the window. ``F_c`` is 50 bits wide and never
saturates.

The allowance and the leak cap are::

   Z_c = min(2**48 - 1, (P'_c * k_c) >> 30)
   U_c = min(2**48 - 1, (M_c * k_c) >> 30)

with ``k_c = (beta_c**2 * f) >> 16``, where ``beta_c`` is the EVM budget and
``f`` the stage's share, ``stage_cfg.budget_share`` in stage 0 and 65536
(one) in later stages. ``P'_c`` is a register loaded with ``P_c`` in every
clock, which puts it in step with ``M_c``. ``Z_c`` and ``U_c`` in clock
``A`` use ``P'_c``, ``M_c`` and ``k_c`` of clock ``A - 3``, which come
from ``P_c`` and ``Q_c`` of clock ``A - 4``. ``k_c`` in a clock uses the
settings of three clocks earlier.

The bucket's leak is the return of the carrier's room. It is capped by
``U_c`` while the bucket lies above the cap and at most an eighth above
the allowance. The cap flag ``J_c`` is a register loaded in every clock::

   J_c    <= U_c < B_c and B_c <= Z_c + (Z_c >> 3)
   base_c  = U_c if J_c, else B_c

``base_c`` in clock ``t`` is therefore ``U_c(t)`` where ``U_c(t - 1) <
B_c(t - 1) <= Z_c(t - 1) + (Z_c(t - 1) >> 3)``. With the cap, the room
comes back at about the budget rate that the fast meter gives,
``U_c / 2**lambda`` per clock. After a drop the bucket therefore stays
above the falling allowance and pays back the room that the carrier
saved before the drop. A bucket more than an eighth above the allowance
leaks at its own rate, which keeps that refusal to about the time that
``P_c`` takes to settle.

The bucket is held below the allowance by at most the saved room
``G_c``. Both are registers loaded in every clock::

   G_c <= min(Z_c >> 3, max(Z_c >> h, K_c)),   h = max(3, min(6, lambda - 5), lambda - 8)
   H_c <= max(0, Z_c - max(G_c, 1))

The bucket in clock ``t + 1`` is at least ``H_c`` of clock ``t``, which
comes from ``Z_c`` of clock ``t - 1`` and ``G_c`` of clock ``t - 1``, and
``G_c`` of clock ``t - 1`` comes from ``Z_c`` and ``K_c`` of clock
``t - 2``. The allowance holds about 2\ :sup:`lambda` clocks of the
carrier's budget. A carrier that has received cancellation recently can
keep up to an eighth of its allowance unspent, as much as it
received over the last 2\ :sup:`lambda_f` clocks. A carrier that has been
quiet keeps at most ``Z_c >> h``, which is about 2\ :sup:`lambda - h`
clocks of its budget: 32 clocks for ``lambda`` from 8 to 11, twice as much
for each step of ``lambda`` up to 14, and 256 clocks from 14 on. The hold
level leaves at least one unit of room wherever the allowance is not zero,
also where ``Z_c >> h`` rounds to zero. The
registers before ``Z_c`` and ``U_c`` in their pipeline are not reset,
so both are held at zero in the three clocks that follow a clock with
``clear`` asserted or ``rst_n`` low. ``G_c``, ``H_c`` and ``J_c`` are zero
in a clock that follows a clock with ``clear`` asserted or ``rst_n`` low.

In clock ``A`` the gate tries the part of carrier ``c`` of a granted peak at
the full size and at a half, a quarter and an eighth of it. For the shift
``r`` from 0 to 3 it charges ``E_c >> 2r`` and tests

``B_c(A - 1) + (E_c >> 2r) + Y_c(r) + F_c(A) <= Z_c(A)``

where ``B_c(A - 1)`` is the bucket's value one clock earlier and ``Y_c(r)``
what the other parts of the same peak put into carrier ``c`` at the same
shift (see `Spill between carriers`_, zero with the reset spill table). The
smallest ``r`` that passes this test and the neighbour tests of the same
section is the part's own shift. Every part of the peak that has an own
shift is admitted at the peak's shift ``R``, the largest own shift among
them, because each test counted the other parts at its own shift only. The
generator then gets ``gamma_c`` divided by ``2**R``, with the real and
imaginary parts each rounded toward zero::

   gamma_c.i <= sign(gamma_c.i) * (|gamma_c.i| >> R)
   gamma_c.q <= sign(gamma_c.q) * (|gamma_c.q| >> R)

and ``E_c >> 2R`` enters ``F_c``. Rounding toward zero keeps the charge at
or above the predicted energy of the coefficient that goes in, because
``|gamma_c|**2`` falls by at least ``4**R``. For example, ``gamma_c = (-9,
-3)`` with ``eps_c = 7680`` has ``E_c = 675``. At ``R = 2`` the generator
gets ``(-2, 0)`` and ``F_c`` is charged 42, where ``(-2, 0)`` alone
predicts 30. A floor shift would give ``(-3, -1)``, which predicts 75 and
would exceed the charge.

If no shift passes, the part is refused and ``gamma_c`` is set to zero.
``budget_refusal[c]`` is asserted in clock ``A + 1`` whenever less than the
full part goes in, so it counts the fractions as well as the parts set to
zero. Whether a part
carries a pulse (see `Pulse allocator`_) is tested first. A part that
carries no pulse is neither admitted nor refused, and it adds nothing to
``F_c`` or to the charge. A dropped peak does not reach the gate.

The fractions matter for the largest peaks. A carrier that runs near its
allowance has little room left when a large peak arrives, and a peak that
does not fit whole still cancels a half, a quarter or an eighth of its
excess instead of none. The peak's shift ties its parts together, so one
carrier with little room lowers the cancellation of every carrier on that
peak, and the neighbours' spill never shuts a carrier out while the eighths
of the whole peak fit.

The measured energy charges the coherent overlap of pulses that a sum of
per-pulse energies would miss, and the prediction charges the pulses that
have been admitted but not yet measured.

The hold level and the fast meter together limit the allowance that a
quiet carrier can save. Without them, a carrier that receives no
cancellation for a long time empties its bucket while ``P_c`` keeps its
allowance. If its power then drops, ``P_c`` follows the old power for about
2\ :sup:`lambda` clocks and the carrier can spend a whole allowance of the
old power at once. The hold level keeps the bucket within ``G_c`` of the
allowance. After a drop of more than about 2 dB the fast meter pulls the
leak cap down towards 1.25 times the new budget within about
2\ :sup:`lambda_f` clocks. The allowance falls with ``P_c`` faster than
the capped leak lowers the bucket, so once the saved room is spent the
gate refuses the carrier's parts until ``P_c`` has settled near the new
power. The bucket then lies up to an eighth of the new allowance above
it and leaks at about 1.25 times the new budget, and the refusal ends
about 2\ :sup:`lambda` / 10 clocks later. After a smaller drop the
carrier spends at about the rate of its new budget.

While a carrier's power holds, the gate does not refuse its parts for
good. The allowance comes from ``P_c``, which loses at most
``P_c >> lambda`` and a carry per clock. At steady power it falls below a
bucket held at an earlier allowance only by the swings of ``P_c`` over
about 2\ :sup:`lambda` clocks. The bucket leaks at least the smaller of
``B_c`` and ``U_c`` shifted by ``lambda``, exact on average, until the
hold level stops the room at ``G_c``. The fast meter's dips over
2\ :sup:`lambda_f` clocks are far larger than a quiet carrier's room
``Z_c >> h`` on a noise-like carrier. They slow the return of the room
and take none of it away. In the model and the RTL, four adjacent 20 MHz
carriers at ``lambda`` of 8, 10, 11, 13 and 14 leave some carrier of a
stage without room in at most 3% of the clocks (*Verification plan*,
``test_cfr_adjacent.py``). Leak shifts 9, 12, 15 and 16 were not run.

The cap also lowers the long-run rate of a busy carrier a little, to the
mean of ``U_c / 2**lambda``, most at a short leak and on a narrow carrier.

This holds for a carrier of any power whose allowance is not zero.
A carrier whose allowance lies below 2\ :sup:`lambda` regains room at
``Z_c / 2**lambda``, a fraction of a unit per clock, up to at least one
unit, and a part whose spill into it fits that room meets it again. The
allowance is zero, and every part that puts energy into the carrier is
refused, only where ``P_c * k_c`` is below 2\ :sup:`30`. That is a carrier
rms of about 2 at ``lambda = 8`` and a 2.5% budget, and below 1 from
``lambda = 12`` on, where the budget rounds to nothing.

The saved room ``G_c`` follows the spend meter so that a carrier at steady
power keeps the room it needs for the next cluster of peaks, while a
carrier that has been quiet loses it. A carrier that receives cancellation
at half its budget rate or more keeps up to an eighth of its allowance,
which is what a large peak after a short pause needs. A quiet carrier keeps
at most ``Z_c >> h``, so once its bucket rests at the hold level it takes
the eighths of a peak back in whenever ``E_c + Y_c(0)`` is at most
``64 * (Z_c >> h)`` and nothing else is in flight. That is the whole allowance for ``lambda`` from 11 to 14, and a
quarter of it at ``lambda = 16``. The cost is the case of a carrier that received cancellation in the last
2\ :sup:`lambda` clocks, paused, and drops in power exactly when a
cluster of peaks arrives, which `Limits after a power drop`_ gives.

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

A part is counted twice for a while, which costs room but never admits
more than the allowance. Its prediction stays in ``F_c`` until clock ``A +
42`` while its samples enter ``B_c`` from about clock ``A + 9`` on, and a
carried charge of input clock ``u`` stays in ``F_c`` until ``u +
PEAK_LATENCY + 54`` while the earlier pulse enters ``B_c`` from ``u +
PEAK_LATENCY + 21`` and its spill from ``u + PEAK_LATENCY + 37``. The
excess is at most the part's own charge, for at most 34 clocks. Releasing
the prediction sample by sample would need a second pulse energy per
sample, and the double count leaves the limits below on the safe side.

Spill between carriers
~~~~~~~~~~~~~~~~~~~~~~

A 64-sample pulse is not confined to its own carrier's band. The pulse of a
20 MHz carrier keeps about 76% of its energy in its occupied band, and on
carriers about 2 MHz apart much of the rest lands in the neighbour's band.
The neighbour's bucket measures only the neighbour's own cancellation
``t_d``, so the gate charges each bucket with the spill that it receives
from the other carriers' parts, whichever group they belong to. The spill is
predicted from the branch's spill table, never measured.

Each entry of the spill table holds two energies of the pair of carriers
``c`` and ``d`` in the format of ``eps_c`` (unsigned Q6.10). ``eta[c][d]``
is the energy of carrier ``c``'s pulse in the occupied band of carrier
``d``. ``xi[c][d]`` bounds the cross term of the two carriers' pulses in
that band. You compute both from the pulse tables and the carrier
frequencies, with ``N = 4096``, ``f_s = 737.28`` MHz, the frequencies
``f_c`` and ``f_d`` of the two carriers and the occupied bandwidth ``W_d``
of carrier ``d``::

   G_x(f)    = sum over n from -31 to 31 of (T_x[|n|] / 16384) * cos(2 * pi * f * n / f_s)
   eta[c][d] = ceil(1024 / N * sum over k in K of G_c(f_k - f_c)**2)
   xi[c][d]  = ceil(1024 / N * sum over k in K of |G_c(f_k - f_c)| * |G_d(f_k - f_d)|)

with ``f_k = f_s * k / N``. ``K`` holds every ``k`` from 0 to ``N - 1`` for
which ``f_k - f_d``, wrapped into ``-f_s / 2`` to ``f_s / 2``, lies within
``W_d / 2``. The frequencies ``f_k - f_c`` and ``f_k - f_d`` are wrapped in
the same way. ``G_x`` is real because the pulse is symmetric. The sum of
``G_c**2`` over every ``k`` gives ``eps_c`` before rounding, so
``eta[c][d]`` is at most ``eps_c + 1``. The diagonal entries are not stored.
Both stages use the same table, because they use the same pulse table.
Entries of carriers whose bands lie further apart than the pulse's skirts
can stay zero, which is the reset value.

With the coefficients ``gamma_c`` and ``gamma_d`` of two parts of one peak,
and ``|gamma|**2 = gamma.i**2 + gamma.q**2``, the gate forms::

   V_cd = (|gamma_c|**2 * (eta[c][d] + xi[c][d])) >> 10
   T_cd = (|gamma_d|**2 * xi[c][d]) >> 10

in the same clocks as ``E_c``, with ``T_cd`` zero where part ``d`` carries
no pulse. ``V_cd`` is the spill of part ``c`` into
carrier ``d`` with part ``c``'s half of the cross-term bound, and ``T_cd``
is part ``d``'s half. The cross term of the two pulses in ``d``'s band is at
most ``2 * |gamma_c| * |gamma_d| * xi[c][d]``, which is at most ``(|gamma_c|**2
+ |gamma_d|**2) * xi[c][d]``, so ``V_cd + T_cd`` covers the spill and the
cross term in every phase. Both shrink by at least ``4**r`` with the shift
of their own part.

On a granted peak, let ``S`` be the parts that carry a pulse. The own test
of part ``d`` at shift ``r`` (see `EVM budget gate`_) counts

``Y_d(r) = sum over c in S, c != d of ((V_cd >> 2r) + (T_cd >> 2r))``

so every other part and the own half of each cross term at the tried shift,
each term shifted on its own. The neighbour test at shift ``r`` on carrier
``d`` is

``B_d(A - 1) + Y_d(r) + F_d(A) <= Z_d(A)``

which is the own test of ``d`` without ``d``'s own energy, and is the same
for every part ``c != d``. It is made for every carrier, whether or not
``d`` is in ``S``.

A carrier with little room next to a loud one would fail its neighbour
test at every shift on every large peak, and so refuse the parts of
carriers that put almost nothing into it. The pair of carriers ``c`` and
``d`` is therefore weak when ``eta[c][d] + xi[c][d]`` is below 256 (a
quarter in the format of ``eps_c``), and strong otherwise. The weak
neighbour test at shift ``r`` on carrier ``d`` counts only the parts that
are weak towards ``d``::

   B_d(A - 1) + sum over e in S, e != d, (e, d) weak of (V_ed >> 2r) + F_d(A) <= Z_d(A)

Part ``c`` meets carrier ``d`` at shift ``r`` if the neighbour test on
``d`` passes at ``r``, or if ``(c, d)`` is weak, the weak neighbour test
on ``d`` passes at ``r`` and the neighbour test on ``d`` fails at ``r =
3``. Part ``c`` has shift ``r`` as its own shift if ``r`` is the smallest
shift at which its own test passes and it meets every carrier ``d != c``
with ``eta[c][d] != 0`` or ``xi[c][d] != 0`` (row ``c`` of the table) whose
``enable`` bit at the peak sample is high. A part without an own shift is
refused, ``gamma_c`` is set to zero and ``budget_refusal[c]`` is asserted.
The peak's shift ``R`` is the largest own shift of the parts of the peak,
and every part with an own shift is admitted at ``R``, also one whose own
shift is smaller and one whose coefficient rounds to zero at ``R``.
``budget_refusal[c]`` is asserted for every part admitted at ``R > 0``. A
disabled carrier transmits nothing, so spill into it is not tested. It is
still charged, which does no harm. The sums of the tests and of the
pending spill below are formed exactly, without saturation.

The energy that the peak puts into carrier ``d`` beside ``d``'s own part is

``X_d = sum over admitted c != d of (V_cd >> 2R) + (sum over admitted c != d of (T_cd >> 2R) if d is admitted, else 0)``

The pending spill of a granted peak decided in clock ``A``, ``Y_d(R)`` if
some part of the peak is admitted and zero otherwise, is part of ``F_d`` in
clocks ``A + 1`` to ``A + 4``. ``X_d`` is the ``x_d`` of
the bucket and spend meter inputs of clock ``A + 3``, so ``B_d(A + 4)``
holds it, and in every other clock ``x_d`` is zero. Every stage but the last
also sends ``X_d`` on ``out.spill`` and in its charge with the peak's
sample. A later stage feeds it into its own buckets in the clock of that
sample's energies (``s_c``) and counts it in flight through the charge
until then, so the spill of stage 0 counts against the full budget in
stage 1 as well.

An operator can retune its carrier or load a new pulse while the stages
run, and the table is then stale. The register file marks such a carrier
(``spill_stale[c]``, see *Interface specification*, ``BR_CFR_STALE``).
While carrier ``c`` is marked, the gate takes both energies of every entry
of row ``c`` and of column ``c`` as 0xFFFF, the full scale of the field,
which bounds the spill and cross term of every pulse whose table entries
are at most 1.0 (16384) in magnitude, because such a pulse has ``eps`` below
63. The parts that spill into a marked carrier, and its own parts, then go
in only as far as that bound fits, often not at all, until the host has
rewritten the row and column and cleared the mark. A marked entry counts as
nonzero for the neighbour test. A peak decided 8 clocks or more after the
write that sets or clears a mark uses the new mark, and one decided earlier
can use either.

The tests are safe because every term of every test shrinks as the shift
grows, so a test that passes at a part's own shift also passes at the
peak's shift ``R``, and every admitted part goes in at ``R``. If part ``d``
is admitted, its own test at ``R`` counted ``E_d >> 2R`` and every ``V_cd
>> 2R`` and ``T_cd >> 2R`` of the parts in ``S``, which covers its charge
and ``X_d``. If it is not, ``X_d`` holds no ``T`` term, and the neighbour
test on ``d`` at ``R`` of any admitted part counted every ``V_cd >> 2R``.
Either way the energy that enters bucket ``d`` on the peak is at most what
a passed test counted. A part that meets ``d`` only through the weak test
does so when the neighbour test on ``d`` fails at every shift. Then the own
test of ``d``, which counts more, fails too, and every part that is strong
towards ``d`` has no own shift, so only weak parts put energy into ``d``,
and the weak test at ``R`` counted all of them.

The rule has these limits:

* A quiet carrier keeps less room than a busy one, so a peak with a part
  that spills into it goes in only as far as the quiet carrier's room
  allows, often as eighths. An operator that lowers its carrier's budget
  or power therefore cuts the cancellation of the other operator's
  carriers on the same peaks. It stops it only on peaks whose eighths do
  not fit.
* The peak's shift is common to all its parts, so a carrier far from the
  others still goes in at the shift of the carrier with the least room,
  even through weak entries.
* A carrier with little room next to a loud carrier of the same peak
  refuses the loud carrier's part, and its own, while the eighths do not
  fit. This is the budget of the quiet carrier at work.
* The cross term of the spills of two other carriers into the same band
  is not charged. It arises only where a carrier has neighbours with spill
  on both sides, and it is at most ``2 * sqrt(V_ad * V_bd)`` per peak.
* The table is only as good as the pulse tables and frequencies it was
  computed from. The host window cannot read the pulse tables (see
  *Interface specification*, section Address map), so the host must compute
  it from the pulse shapes that it gives the operators, and it must rewrite
  it whenever a carrier's frequency, bandwidth or pulse changes.
* The charge and spill fields of the bus and ``X_d`` saturate at
  2\ :sup:`42` - 1. With coefficients near the 18-bit clamp and spill
  energies near 64, ``X_d`` of three parts can pass that, and the bucket
  and a later stage then count less than was admitted.

Limits after a power drop
~~~~~~~~~~~~~~~~~~~~~~~~~

Every carrier's EVM must stay within its budget plus 0.3 percentage points
over every 0.5 ms slot (184,320 clocks). For a budget of ``b`` percent this
is a multiple of at most ``1 + 0.3 / b`` of the budget, which is 1.12 at
2.5%, 1.06 at 5% and 1.03 at 10%. The worst case is a carrier that has
saved room when its power drops and then spends every admitted unit at
once.
The figures below come from the clock-by-clock run of that case in the
CFR study (``greedy_two_stages`` in ``dv/nr/cfr_study.py``, which
``make cfr-study CFR_STUDY_PART=credit`` runs) with the hold shift of each
row, ``h`` of `EVM budget gate`_ for a quiet carrier and 3 for an active one,
and are multiples of ``beta_c``. The run keeps the meters and buckets as
integers with the exact leak, for a carrier energy of 2\ :sup:`24` per clock
before the drop and a 2.5% budget.

For one stage and a drop by a power ratio ``D``, the cancellation energy
over a window of ``W`` clocks that starts at the drop is at most about what
the carrier saved, plus about the rate of its new budget. With ``S``
clocks of saved budget, the EVM over the window is then at most about

``beta_c * sqrt(f) * sqrt((D * S + W) / W)``

After a drop of more than about 2 dB the gate refuses every part for a
while, which the clock-by-clock run below counts, so its figures lie below
this bound. A burst of ``D * S`` clocks of the new budget must fit into one slot, so ``S``
depends on what the carrier received before the drop:

* A *quiet* carrier received no cancellation in the 2\ :sup:`lambda + 2`
  clocks before the drop. Its spend meter is below ``Z_c >> h``, and ``S =
  2**(lambda - h)``.
* An *active* carrier received cancellation at half its budget rate or
  more until a pause of about 2\ :sup:`lambda` / 8 clocks just before
  the drop. It can have saved ``S = 2**lambda / 8``.

With both stages, stage 1 decides with stage 0's charge wherever its pulse
overlaps stage 0's pulse, so their saved allowances on one peak are bounded
by stage 1's. The two pulses then add in amplitude, or in part where they
overlap in part, which the charges do not predict. A stage 1 peak more than
32 clocks before stage 0's peak is decided before the charge counts, and one
more than 76 clocks before it is decided even before stage 0 decides. Their
pulses do not overlap and add in power, but both stages can spend their
saved allowance, ``(1 + f) * S`` clocks of saved budget together.

The run covers both cases, stage 1 with the charge and pulses that add in
amplitude, and stage 1 without the charge and pulses that add in power. A
partial overlap is decided with the charge and has a smaller cross term
than pulses on the same sample, so the first case bounds it. The next table
gives the worse of the two cases in each entry, as the worst EVM over the
slot that starts at the drop, over stage 0 shares of 0.25, 0.5, 0.8 and 1
and with the same ``lambda`` in both stages, for a quiet and an active
carrier. A slot that starts earlier holds less cancellation and more
carrier energy.

.. list-table:: Both stages, worst EVM over a 0.5 ms slot after a drop
   :header-rows: 1
   :widths: 8 12 8 8 8 8 8 8 8 8 8

   * - ``lambda``
     - Before the drop
     - 1.5 dB
     - 2 dB
     - 2.5 dB
     - 3 dB
     - 6 dB
     - 10 dB
     - 13 dB
     - 17 dB
     - 20 dB
   * - 8
     - quiet
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.002
     - 1.004
     - 1.014
     - 1.031
   * - 8
     - active
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.002
     - 1.004
     - 1.014
     - 1.031
   * - 10
     - quiet
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 0.998
     - 0.996
     - 0.997
     - 1.005
     - 1.020
   * - 10
     - active
     - 1.001
     - 1.001
     - 1.001
     - 1.001
     - 1.000
     - 1.001
     - 1.007
     - 1.031
     - 1.070
   * - 11
     - quiet
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 0.994
     - 0.988
     - 0.987
     - 0.992
     - 1.006
   * - 11
     - active
     - 1.002
     - 1.002
     - 1.002
     - 1.002
     - 0.999
     - 1.000
     - 1.011
     - 1.052
     - 1.120
   * - 12
     - quiet
     - 1.001
     - 1.001
     - 1.000
     - 0.999
     - 0.988
     - 0.974
     - 0.971
     - 0.976
     - 0.994
   * - 12
     - active
     - 1.004
     - 1.004
     - 1.004
     - 1.004
     - 0.998
     - 0.998
     - 1.019
     - 1.094
     - 1.214
   * - 13
     - quiet
     - 1.001
     - 1.001
     - 1.000
     - 0.999
     - 0.975
     - 0.945
     - 0.937
     - 0.942
     - 0.971
   * - 13
     - active
     - 1.008
     - 1.009
     - 1.009
     - 1.008
     - 0.995
     - 0.996
     - 1.035
     - 1.172
     - 1.384
   * - 14
     - quiet
     - 1.002
     - 1.002
     - 1.000
     - 0.997
     - 0.950
     - 0.887
     - 0.865
     - 0.870
     - 0.922
   * - 14
     - active
     - 1.016
     - 1.017
     - 1.018
     - 1.016
     - 0.990
     - 0.990
     - 1.066
     - 1.316
     - 1.672
   * - 15
     - quiet
     - 1.002
     - 1.002
     - 0.998
     - 0.991
     - 0.891
     - 0.737
     - 0.661
     - 0.597
     - 0.625
   * - 15
     - active
     - 1.031
     - 1.035
     - 1.035
     - 1.032
     - 0.979
     - 0.980
     - 1.126
     - 1.564
     - 2.135
   * - 16
     - quiet
     - 1.002
     - 1.002
     - 0.994
     - 0.979
     - 0.758
     - 0.302
     - 0.301
     - 0.420
     - 0.571
   * - 16
     - active
     - 1.061
     - 1.068
     - 1.068
     - 1.063
     - 0.958
     - 0.976
     - 1.345
     - 2.119
     - 2.990

For a quiet carrier the requirement holds over every 0.5 ms slot for drops
up to 20 dB at every ``lambda`` of the table and every budget up to 9.7% at
``lambda = 8`` (1.031), up to 15% at 10 (1.020), up to 50% at 11 (1.006)
and for every budget that the field holds from 12 up, where the worst
drops, of 1.5 to 2.5 dB, reach 1.002 of the budget.
For an active carrier the largest drop up to which every drop of the grid
passes depends on the budget, through the limit ``1 + 0.3 / b``:

.. list-table:: Largest drop of an active carrier within its budget plus 0.3 points
   :header-rows: 1
   :widths: 16 28 28 28

   * - ``lambda``
     - 2.5% (1.12)
     - 5% (1.06)
     - 10% (1.03)
   * - 8
     - 20 dB
     - 20 dB
     - 17 dB
   * - 10
     - 20 dB
     - 17 dB
     - 13 dB
   * - 11
     - 17 dB
     - 17 dB
     - 13 dB
   * - 12
     - 17 dB
     - 13 dB
     - 13 dB
   * - 13
     - 13 dB
     - 13 dB
     - 10 dB
   * - 14
     - 13 dB
     - 10 dB
     - 10 dB
   * - 15
     - 10 dB
     - 10 dB
     - under 1.5 dB
   * - 16
     - 10 dB
     - under 1.5 dB
     - under 1.5 dB

This is the price of the room that a carrier at steady power keeps for its
next cluster of peaks. Over a window of one time constant (2\ :sup:`lambda` clocks) the
two stages can still reach 2.26 times the budget after a 10 dB drop at
``lambda = 8``, so the limit is given per slot only.

The tables assume that every admitted unit costs what the gate predicts.
Overlapping pulses of neighbouring peaks in one stage can add in amplitude
too, and the bucket measures that only up to 42 clocks later, so a dense
stream of peaks right after a drop spends more than the tables show. For a
quiet carrier the margin covers it, and the requirement is shown by test at
a 2.5% budget with a stage 0 share of 0.5, at ``lambda`` of 10 and 14 with
both stages on the same peak samples, at 12 with every stage 1 peak in the
clock before stage 0's, and at 10 with budgets of 12.5%. For an active
carrier it does not. At ``lambda = 14`` and a 2.5% budget, with dense peaks
until a pause of 2\ :sup:`lambda` / 8 clocks before the drop, the test
measured 2.33% over the slot after a 10 dB drop, within the limit, and
3.07% after a 13 dB drop, where the table gives 2.67% (see `Verification`_).
Under a dense stream the last table therefore overstates the largest drop
of an active carrier. The measured limit at ``lambda = 14`` and 2.5% is
10 dB, and the other entries of that table are not measured.

The hardware does not limit ``lambda``. Pick it from the last table for the
largest budget and the largest drop of an active carrier that the radio
must carry, with a margin where peaks are dense. At 2.5% that is 14 for
drops up to 10 dB.

PAPR within the budgets
~~~~~~~~~~~~~~~~~~~~~~~

The float model of the two stages gives the PAPR of the next table on plan
``mixed`` (40 symbols) with every budget at 2.5%. The PAPR within the
budgets is the lowest PAPR at thresholds of 7.5 to 8.4 dB whose worst EVM
is at most 2.8%. The float model leaves out the carried charge, which
lowers the room of stage 1 further, so the figures understate the PAPR of
the hardware. It does not follow the spend meter either. Its row with an
eighth of the allowance saved is the room that the spend meter leaves a
carrier at steady power, where every carrier receives cancellation all the
time, and its row with 256 clocks is the bound that the spend meter
replaces.

.. list-table:: PAPR on plan ``mixed`` in the float model
   :header-rows: 1
   :widths: 10 16 22 30 22

   * - ``lambda``
     - Saved budget
     - PAPR within the budgets
     - At thresholds of 7.5 dB, PAPR and EVMs
     - Make target
   * - 14
     - an eighth of the allowance (2,048 clocks)
     - 8.08 dB (thresholds 8.0 dB)
     - 8.73 dB, 2.42, 2.05, 2.35, 2.41%
     - ``make cfr-study CFR_STUDY_PART=hold``, label ``gated``
   * - 14
     - 256 clocks
     - 8.60 dB (thresholds 8.4 dB)
     - 8.90 dB, 2.11, 1.83, 2.05, 2.09%
     - ``make cfr-study CFR_STUDY_PART=hold``
   * - 10
     - 128 clocks (an eighth of the allowance)
     - 8.78 dB (thresholds 8.4 dB)
     - 9.00 dB, 1.86, 1.64, 1.81, 1.85%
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
   * - ``spill_stale[c]``
     - bit
     - Carrier ``c``'s spill entries are stale (``BR_CFR_STALE``), see
       `Spill between carriers`_.
   * - ``spill_table[c][d]``
     - two unsigned Q6.10
     - ``eta[c][d]`` and ``xi[c][d]``, the energy of carrier ``c``'s pulse
       in the band of carrier ``d`` and the bound of the cross term there
       (``BR_CFR_SPILL``), see `Spill between carriers`_. The diagonal is
       zero.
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
later. A change of ``leak_shift`` reaches the gate one clock
later. Change the spill table only while the peak detector is off, as
you do the pulse table, because a peak decided within 8 clocks of the
change can use either value. Every other field acts in the clock given
above.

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
(``P_c``, ``P'_c``, ``Q_c``, ``M_c``, ``K_c``) with their remainders and
carries, the allowance, leak cap, cap flag, saved room and hold
registers (see `EVM budget gate`_ for the three clocks after reset), the
in-flight energies and the spill waiting for the bucket (``x_c``).
The delay lines are not reset. The stage therefore drives ``out`` to zero
until a sample taken after reset reaches it, ``L`` clocks after reset is
released, and ignores peak records, bucket inputs and carried charges that
refer to samples from before the release.

While ``clear`` is asserted the stage takes zeros instead of ``in``,
ignores peak records, and holds the allocator, the generators, the buckets,
the meters with their remainders and carries, the cap flag, the saved room
and hold levels, the in-flight energies, the
spill waiting for the bucket and the peak pipeline at their reset state. ``out`` is zero from the clock after ``clear`` is
first asserted until the first sample taken after its release, ``L`` clocks
after the release. Peak records that refer to samples taken during
``clear`` are ignored, and such samples feed zero into the buckets and
meters, which keep leaking. A peak record is lost if ``clear`` is asserted
in any clock from ``P`` to ``A``. No ``peak_drop`` or ``budget_refusal``
strobe is given in a clock with ``clear`` high. The carried
charge of input clock ``u`` is part of ``F_c`` in a clock ``t`` of its
window only if ``clear`` was low in every clock from ``u`` to ``t - 1``, so
``F_c`` never gives back a charge that it did not take. The same holds for
the pending spill of a peak, which ``clear`` removes from ``F_c`` for good,
and ``in.spill`` of a sample taken during ``clear`` is not fed.
``out.charge`` and ``out.spill`` are zero whenever ``out`` is.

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
     - Both stages cancel the same peaks, from 1.9 times the composite rms,
       with the same pulses and stage 0 at a share of one half. A model run
       of the second stage that checks only its own pulses against that
       share exceeds the budget on at least one carrier. The EVM of the
       summed cancellation of the design stays within the budget plus 0.3
       points on every carrier.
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
   * - ``slot_after_drop_wide_budget_leak10``
     - The slot case at ``lambda = 10`` with every budget at 12.5%
       (``0x2000``). Every carrier's EVM over the slot stays within its
       budget plus 0.3 points.
   * - ``slot_after_drop_active_leak14``
     - The slot case at ``lambda = 14`` with carriers that receive dense
       peaks until a pause of 2\ :sup:`lambda` / 8 clocks before drops of
       10 and 13 dB. It fails on the 13 dB drop (3.07%) and is a known
       issue.
   * - ``charge_alignments``
     - Pairs of peaks at ``lambda = 8`` with steady carrier energies, one
       in stage 0 and one in stage 1 at -76, -33, -32, -17, -16, -1, 0 and
       +15 clocks from it. Carrier 1 has a weight of zero, so that the
       peak's shift is carrier 0's own. The part of carrier 0 is 0.6 of
       stage 1's room and fits stage 0's share of 0.75 whole. Stage 0 admits it whole
       every time, and stage 1 refuses the full part exactly when its
       peak lies 32 clocks or less before stage 0's peak or after it
       (-32 to +15).
   * - ``spill_neighbour``
     - Carriers 1 (20 MHz, group 0) and 2 (40 MHz, group 1) about 2 MHz
       apart, with the spill table from the formula of `Spill between
       carriers`_ and budgets of 5% in group 0 and 1% in group 1. Peaks of
       group 1 alone fill carrier 2's bucket first, then peaks with parts
       in both groups follow. Bit-true against the model. Over the second
       part the
       EVM of every carrier, counting all cancellation in its band whichever
       carrier's pulse put it there, stays within its budget plus 0.3
       points, and stage 0 refuses more parts of carrier 1 than a model run
       without the spill table.
   * - ``spill_stale``
     - The case of ``spill_neighbour`` with carrier 2's entries marked stale.
       Bit-true against the model run with row 2 and column 2 at full
       scale. Carrier 2 stays within its budget plus 0.3 points, and stage
       0 refuses more parts of carrier 1 than with the table alone.
   * - ``saved_room``
     - At ``lambda = 12``, stage 0 gets parts of carrier 0 at twice its
       budget rate for 2,000 clocks, with carrier 1 at a weight of zero so
       that the peak's shift is carrier 0's own. A part of 380 clocks of its
       budget after a pause of 500 clocks goes in whole, and the same part after
       2\ :sup:`lambda + 1` clocks without cancellation goes in as a
       fraction. Bit-true against the model.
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
