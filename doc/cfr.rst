CFR cancellation
================

Each branch has two CFR stages in series. A stage takes the composite from
the combiner or from the stage before it, finds its peaks with the peak
detector (see *CFR peak detection*), and subtracts band-limited cancellation
pulses from a delayed copy of the composite. The cancellation part of a
stage contains the pulse allocator, eight pulse generators, the EVM budget
gate, the per-carrier sums, the upconversion and the subtractor. One pulse
table per branch holds the pulse shapes of both stages.

Every pulse is built per carrier. The excess ``alpha_g`` of operator group
``g`` is cancelled only in the carriers of group ``g``, each with its own
pulse shape and frequency, so the noise of a pulse falls inside the carriers
that pay for it.

Ports
-----

.. list-table:: Ports of ``sdf_cfr_stage``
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
     - Soft reset of the branch.
   * - ``stage_cfg``
     - in
     - ``cfr_stage_cfg_t`` of this stage, see `Settings`_.
   * - ``carrier_cfg``
     - in
     - ``carrier_cfg_t`` of the four carriers.
   * - ``pulse_table``
     - in
     - The branch's pulse table.
   * - ``in``, ``out``
     - in, out
     - ``cfr_bus_t`` with the composite and its side information
       (``main``), the raw composite (``raw``), the cancellation of the
       stages so far (``cancel``) and the energy they charged on each peak
       (``charge``).
   * - ``peak_drop[g]``
     - out
     - One-clock strobe, a peak of group ``g`` found no generator.
   * - ``budget_refusal[c]``
     - out
     - One-clock strobe, the gate admitted less than the full part of
       carrier ``c``.

Every field of ``in`` leaves on ``out`` with the delay of ``x``. The fields
of ``main`` other than ``x`` and ``x0`` leave unchanged. ``raw`` holds the
composite and its group-0 part as they entered stage 0, which takes its own
input as the raw composite. ``charge[c]`` (42 bits) is nonzero only in the
clock that holds a peak sample, where it is the sum of what the earlier
stages charged for carrier ``c`` on that peak. Every stage but the last
adds its own admitted charge, saturated at 2\ :sup:`42` - 1, and the last
stage drives zero.

Latency
-------

A sample that enters in clock ``u`` leaves in clock ``u + L``, with
``L = STAGE_LATENCY = PEAK_LATENCY + 38`` (76 clocks) whatever the settings.
``L`` is the latency from a peak sample at the input to the first sample of
its pulse at the subtractor plus half the pulse span, so every pulse is
centred on its peak. The long delay segments are held in ``sdf_ram_1r1w``
register files.

A peak record that leaves the detector in clock ``P`` with slot ``s``
refers to the peak sample ``n_k = 2 * (P - PEAK_LATENCY) + s``.

.. list-table:: Clocks of one peak
   :header-rows: 1
   :widths: 30 70

   * - Clock
     - Event
   * - ``P``
     - The record is valid. Each carrier's group, enable and phase word of
       the peak sample are picked.
   * - ``P + 7``
     - The coefficients are known. An empty peak leaves, and a peak whose
       pulses are all in the other group passes to that group.
   * - ``P + 11``
     - The allocator decides.
   * - ``A = P + 12``
     - The grant or ``peak_drop`` is valid, and the budget gate decides.
   * - ``A + 1``
     - ``budget_refusal`` is valid. The generator runs its first count.

Coefficients
------------

For every valid record the stage forms one coefficient per carrier,
``gamma_c = alpha_g * w_c * conj(e^(j theta_c))``, with ``g`` the carrier's
group, ``w_c`` its CFR weight (read in clock ``P + 1``) and ``theta_c`` its
phase word at the peak sample. With ``sat18`` a clamp to 18 signed bits and
``cos`` and ``sin`` from ``sdf_sincos`` (*Carrier combiner*, section Sine and
cosine generator)::

   v_i = sat18((alpha_g.i * w_c + 2**14) >> 15)
   v_q = sat18((alpha_g.q * w_c + 2**14) >> 15)
   gamma_c.i = sat18((v_i * cos + v_q * sin + 2**14) >> 15)
   gamma_c.q = sat18((v_q * cos - v_i * sin + 2**14) >> 15)

Set the weights of the enabled carriers of a group to sum to one (32768),
so that the group's pulses add up to ``alpha_g`` at the peak.

Pulse allocator
---------------

The guaranteed shares are clamped group 0 first, ``q_0 = min(G_0, 8)`` and
``q_1 = min(G_1, 8 - q_0)``, with ``G_g`` of ``stage_cfg.guaranteed[g]``. A
group's unused share is ``max(q_g - b_g, 0)``, with ``b_g`` its busy
generators.

The part of carrier ``c`` carries a pulse when the carrier's ``enable`` at
the peak sample is high and ``|gamma_c.i| >= 2`` or ``|gamma_c.q| >= 2``. A
part of one LSB is treated as zero, because with table entries below 1.5
(24,576) it changes the cancellation by at most one LSB. A peak with no
part that carries a pulse is empty and is removed in clock ``P + 7``. It
takes no generator, raises no strobe and changes no state. If no part of
the owner group carries a pulse but a part of the other group does, the
peak passes to the other group in clock ``P + 7``.

In clock ``P + 11`` the owner group may take a generator if the free
generators outnumber the other group's unused share. It takes the lowest
free one. Otherwise the peak is dropped, ``peak_drop`` of the owner group
is raised in clock ``A``, and the peak stays in the signal for the next
stage. A generator granted in clock ``A`` for slot ``s`` is busy in clocks
``A`` to ``A + 30 + s`` and is not granted again before clock ``A + 32``,
which concurrent assertions check.

Pulse generators
----------------

A generator granted in clock ``A`` runs counts ``j = 0`` to ``31 + s`` in
clocks ``A + 1`` to ``A + 32 + s``. Count ``j`` covers the two samples at
offsets ``d = 2 j + m - 32 - s`` from the peak sample, for slot ``m``. The
pulse of carrier ``c`` is ``g_c(d) = T_c[|d|]`` for ``|d| <= 31`` and 0
otherwise, with ``T_c[k]`` read from the pulse table in clock ``A + 2 + j``.
The contribution is the exact product ``gamma_c * g_c(d)`` with the
coefficient that the budget gate admits. A table write therefore reaches
pulses in flight from the next count, so write the table while the peak
detector is off.

Cancellation signal
-------------------

For every carrier and sample::

   c_c(n)  = sat18((sum over generators of gamma_c * g_c(n - n_k) + 2**13) >> 14)
   r_i(n)  = c_c.i * cos - c_c.q * sin
   r_q(n)  = c_c.i * sin + c_c.q * cos
   R(n)    = (sum over all carriers of r(n) + 2**14) >> 15
   R0(n)   = (sum over carriers with group bit 0 of r(n) + 2**14) >> 15
   out.x(n)  = sat16(in.x(n) - R(n))
   out.x0(n) = sat16(in.x0(n) - R0(n))
   out.cancel[c](n) = sat18(in.cancel[c](n) + c_c(n))

``c_c(n)`` is zero while the carrier's ``enable`` of sample ``n`` is low, so
a disabled carrier receives nothing from its first disabled sample, pulses
in flight included. The phase word and the group bit are those of sample
``n``, so a group reassignment moves the rest of a pulse in flight between
``x0`` and ``x - x0``.

EVM budget gate
---------------

The gate keeps, per carrier and stage, buckets that leak at
``lambda = stage_cfg.leak_shift``. ``P_c`` accumulates the carrier's energy,
``B_c`` the measured energy of the cancellation it receives, and the fast
meter ``Q_c`` the carrier's energy with a shorter leak. All are 48-bit
unsigned and saturate. A sample entering in clock ``u`` feeds them in clock
``u + PEAK_LATENCY + 37``::

   P_c <= sat48(P_c - (P_c >> lambda) + e_c(u))
   Q_c <= sat48(Q_c - (Q_c >> lambda_f) + e_c(u))
   B_c <= max(sat48(B_c - (B_c >> lambda) + m_c(u)), H_c)
   M_c <= min(P_c, Q_c * 2**(lambda - lambda_f))

``e_c`` is ``in.main.energy[c]``, a quarter of the energy of the carrier's
two samples, and ``m_c`` is ``sum(t.i**2 + t.q**2)`` of the carrier's
cancellation over both samples. In stage 0, ``t_c = c_c``, and in a later
stage ``t_c = in.cancel[c] + c_c``, the total that the carrier receives.
``lambda_f`` is ``lambda - 2``, or 0 when ``lambda`` is below 2. Clocks
without a sample still leak.

The allowance and the hold level are

.. code-block:: text

   k_c = (beta_c**2 * f) >> 16
   Z_c = min(2**48 - 1, (M_c * k_c) >> 30)
   H_c <= Z_c - (Z_c >> h),   h = max(3, lambda - 8)

with ``beta_c`` the EVM budget and ``f`` the share, ``budget_share`` in
stage 0 and one in later stages. ``Z_c`` in clock ``A`` uses ``M_c`` and
``k_c`` of clock ``A - 3``, and ``k_c`` the settings of three clocks
before. The hold keeps a quiet carrier from saving more than an eighth of
its allowance, and never more than about 256 clocks of its budget, and the
fast meter pulls the allowance down within about 2\ :sup:`lambda_f` clocks
after a drop in power.

``F_c`` holds the predicted energy in flight. A part admitted in clock
``A`` counts ``E_c = ((gamma_c.i**2 + gamma_c.q**2) * eps_c) >> 10``, shifted
as admitted, in clocks ``A + 1`` to ``A + 42``. In a later stage the
``in.charge[c]`` of input clock ``u`` also counts, in clocks
``u + PEAK_LATENCY - 4`` to ``u + PEAK_LATENCY + 54``, so a peak of this
stage under the earlier stage's pulse is decided with that charge counted.

In clock ``A`` the gate tries each carrier's part at shifts ``r`` from 0 to
3 and admits the smallest that passes

``B_c(A - 1) + (E_c >> 2r) + F_c(A) <= Z_c(A)``

The generator then gets each part of ``gamma_c`` shifted right by ``r``
toward zero, which keeps the charge at or above the energy applied. For
example, ``gamma_c = (-9, -3)`` with ``eps_c = 7680`` has ``E_c = 675``, and
at ``r = 2`` the generator gets ``(-2, 0)`` and ``F_c`` is charged 42, where
``(-2, 0)`` alone predicts 30. If no
shift passes, the part is set to zero. ``budget_refusal[c]`` is raised in
clock ``A + 1`` whenever less than the full part goes in. A part that
carries no pulse is neither admitted nor refused.

Stage 0 checks its own cancellation against its share. Later stages check
the carrier's total cancellation against the full budget, because two
stages cancelling one peak add in amplitude.

Limits after a power drop
~~~~~~~~~~~~~~~~~~~~~~~~~

Every carrier's EVM must stay within its budget plus 0.3 percentage points
over every 0.5 ms slot, a multiple of at most ``1 + 0.3 / b`` of a budget of
``b`` percent (1.12 at 2.5%). The worst case is a carrier that was quiet
until its power drops and then spends every admitted unit at once. The
table gives that case in multiples of ``beta_c``, the worse of stage 1 with
the charge and pulses adding in amplitude and stage 1 without it and
pulses adding in power, over stage 0 shares of 0.25 to 1, measured by
``make cfr-study CFR_STUDY_PART=credit``. It leaves out the partial overlap
of a stage 1 peak 17 to 32 clocks before stage 0's, and it assumes that
every admitted unit costs its prediction.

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

At a 2.5% budget the requirement holds for drops up to 20 dB at every
``lambda`` except 11, where it holds up to 17 dB. After a 20 dB drop it
holds for budgets up to 4.1% at ``lambda = 10``, 3.0% at 12 and every budget
at 14. It is shown by test only at a 2.5% budget with a share of one half,
at ``lambda`` of 10, 12 and 14. The hardware does not limit ``lambda``, and
you should set it to 14.

PAPR within the budgets
~~~~~~~~~~~~~~~~~~~~~~~

The float model gives the PAPR below on plan ``mixed`` (40 symbols) with
every budget at 2.5%, as the lowest PAPR at thresholds of 7.5 to 8.4 dB
whose worst EVM is at most 2.8%. It leaves out the carried charge, so it
understates the PAPR of the hardware.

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
     - 128 clocks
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
     - ``eps_c``, ``round(1024 * sum over d from -31 to 31 of
       (g_c(d) / 16384)**2)``.
   * - ``stage_cfg.budget_share``
     - unsigned Q0.16
     - ``f`` of stage 0 (``0x8000`` is one half). Stage 1 ignores it.
   * - ``stage_cfg.leak_shift``
     - 0 to 31
     - ``lambda``. Values from 16 up can saturate the buckets at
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
``T_c[k]``, the pulse at offsets ``+k`` and ``-k``, in signed Q2.14. A pulse
normally has ``T_c[0] = 16384`` and fills the carrier's occupied band.

The table answers a ``mem_req_t`` in the clock of ``valid``. The word
address is ``{c[1:0], k[4:0]}``. A write takes bits 15:0 at the end of that
clock, and a read returns the entry sign-extended, the value before a write
in the same clock. An address of 128 or more completes with ``error``,
changes nothing and reads zero. Reset does not clear the table, so you must
load it before you enable the stage.

Reset and soft reset
--------------------

``rst_n`` resets the allocator, the generators, the buckets, meters,
allowance and hold registers and the in-flight energies, but not the delay
lines. ``Z_c`` is held at zero for three clocks after a clock with ``clear``
or reset, and ``H_c`` for one. The stage drives ``out`` to zero until a
sample taken after reset reaches it, ``L`` clocks after the release.

While ``clear`` is asserted the stage takes zeros, ignores peak records and
holds its state at reset. ``out`` is zero from the clock after ``clear``
rises until ``L`` clocks after its release. A peak record is lost if
``clear`` is asserted in any clock from ``P`` to ``A``, the buckets keep
leaking, and a carried charge counts only if ``clear`` was low from its
input clock on. ``out.charge`` is zero whenever ``out`` is.

Verification
------------

The testbench in ``dv/tests/cfr`` compares both stages bit for bit with the
reference model on every output field and strobe, mostly with peak records
driven directly, and with the real detector in ``detector_frames`` and
``refused_group_split``. Run it with ``make test TEST_ARGS=dv/tests/cfr``.

The EVM of a carrier in these tests is ``sqrt(sum |t_c|**2 / sum |s_c|**2)``
over the window, with ``t_c`` the carrier's cancellation on
``out.cancel[c]`` of stage 1 and ``s_c`` its own baseband signal. The four
carriers are band-limited noise at -180, -60, +50 and +170 MHz, 40, 20, 40
and 20 MHz wide, rms 1500, groups 0, 0, 1 and 1, budgets ``0x0666``. In the
slot tests carriers 1 and 3 drop by 10 and 20 dB after ``4 * 2**lambda``
quiet clocks, and every local maximum above 1.5 times the rms is then a peak
in both stages.

.. list-table:: Stage tests
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - What they show
   * - ``table_access``, ``isolated_peaks``, ``saturation``
     - Pulse table access, every pulse length in both slots with the
       cancellation centred on the peak, and the 18-bit and 16-bit clamps.
   * - ``dense_peaks``, ``guaranteed_shares``
     - Drops per group, generator spacing, a reassignment in flight, and
       guaranteed shares under flooding.
   * - ``budget_step``, ``small_fractions``, ``two_stage_overlap``
     - EVM within budget plus 0.3 points through a 10 dB step and a
       disable, fractions rounded toward zero, and two stages on one peak.
   * - ``empty_peaks``, ``faint_peaks``, ``faint_owner_peaks``
     - Peaks of zero or one LSB take no generator, and owner-less peaks
       pass to the other group.
   * - ``slot_after_drop_leak10``, ``slot_after_drop_leak14``,
       ``slot_after_drop_earlier_leak12``
     - EVM within budget plus 0.3 points over the 0.5 ms slot after 10 and
       20 dB drops.
   * - ``charge_alignments``, ``credit_after_drop``,
       ``credit_after_drop_two_stages``, ``refused_group_split``
     - The carried charge at -76 to +15 clocks, the saved credit after a
       drop, and a refused group's split.
   * - ``leak_extremes``, ``power_steps``, ``meter_saturation``,
       ``clear_midstream``, ``detector_frames``
     - ``lambda`` of 0 to 31, power steps, saturated meters, soft reset
       with pulses in flight, and records from the real detector.

``test_cfr_model.py`` checks the model itself without the RTL.
