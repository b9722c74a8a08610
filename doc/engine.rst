Adaptation engine
=================

The adaptation engine updates the DPD coefficients of one branch per slot.
The job sequencer in the control unit selects the branch, settles the
observation switch and fills a capture buffer with the branch's DPD input
``x`` (the reference) and the feedback ADC samples ``y`` (the observation).
Four units then run in turn on that buffer:

#. ``sdf_align`` finds the delay and the complex gain of ``y`` against ``x``.
#. ``sdf_basis_accum`` forms the basis ``Phi`` of the generalized memory
   polynomial from ``x`` and accumulates the normal equations in fixed
   point, streaming ``x`` and the aligned error ``e`` from ``sdf_align``.
#. ``sdf_solver`` scales and converts the sums to single precision, solves
   the regularized normal equations by Cholesky decomposition, applies the
   damped update to the branch's coefficients ``c`` and holds the linear
   gain.
#. ``sdf_lut_builder`` expands ``c`` into the twelve LUTs and writes them
   into the shadow bank through the coefficient bank's engine port.

The sequencer swaps the banks at the end of the slot only if every unit
reported ``OUTCOME_OK``. The engine is one shared instance, and every unit
serves the branch named in its start command. The rules that tie the engine
to the coefficient bank and the register file are set in *Job sequencing
and adaptation rules*, section Adaptation engine rules.

Conventions
-----------

A sample is a 16-bit two's complement I and Q pair as at the ports. Unless
said otherwise, every fixed-point quantity below is an exact integer, ``>>``
is an arithmetic shift (floor), and ``conj(a) * b`` of two integer complex
values is

.. code-block:: text

   re = a.i * b.i + a.q * b.q
   im = a.i * b.q - a.q * b.i

Floating-point values are IEEE 754 single precision (FP32). Every FP32
operation rounds to nearest, ties to even, and flushes a subnormal result or
operand to zero of the same sign. No operation is fused. ``fl(a op b)``
below is one such operation, and operations run exactly in the order
written. Converting an integer to FP32 rounds once to nearest even. A
complex FP32 word (``sdf_pkg::cfp32_t``) holds the real part in bits 31:0
and the imaginary part in bits 63:32. Complex products in FP32 are formed as

.. code-block:: text

   a * b         re = fl(fl(a.re * b.re) - fl(a.im * b.im))
                 im = fl(fl(a.re * b.im) + fl(a.im * b.re))
   conj(a) * b   re = fl(fl(a.re * b.re) + fl(a.im * b.im))
                 im = fl(fl(a.re * b.im) - fl(a.im * b.re))

and a complex sum or difference adds the real and imaginary parts
separately.

``N`` is the capture length in samples (``CFG.max_capture`` at most), ``B``
the enabled basis count (``ENG_BASIS_COUNT``) and ``D_first`` and
``D_last`` the first and last lag of the programmed lag range. Capture
sample ``n`` counts from 0 at the first captured pair, element 0 of a
capture word being the earlier sample.

Ports
-----

Every unit has ``clk``, ``rst_n`` and the parameter ``CFG``, and takes its
structs as type parameters with the ``sdf_pkg`` types below as defaults.
``start`` and ``done`` are the control interface of `Sequencing and
outcomes`_, and ``settings`` is ``sdf_pkg::eng_cfg_t`` from the register
file.

.. list-table:: Ports of the four units
   :header-rows: 1
   :widths: 18 20 8 54

   * - Unit
     - Port
     - Dir
     - Type and use
   * - all
     - ``start``, ``done``
     - in, out
     - ``eng_start_t``, ``eng_done_t``
   * - all
     - ``settings``
     - in
     - ``eng_cfg_t``
   * - ``sdf_align``
     - ``cap_req``, ``cap_rsp``
     - out, in
     - ``cap_rd_req_t``, ``cap_rd_rsp_t``
   * - ``sdf_align``
     - ``pass_request``
     - in
     - single-clock request for one aligned pass
   * - ``sdf_align``
     - ``stream``
     - out
     - ``aligned_t``, ``x`` and ``e`` of one usable sample per clock
   * - ``sdf_align``
     - ``result``
     - out
     - ``align_result_t``, held from ``done`` until the next ``start``
   * - ``sdf_basis_accum``
     - ``term_cfg``
     - in
     - ``dpd_term_cfg_t`` lags of the 12 DPD terms of the branch
   * - ``sdf_basis_accum``
     - ``pass_request``, ``stream``
     - out, in
     - pass requests and the aligned stream of ``sdf_align``
   * - ``sdf_basis_accum``
     - ``ws_req``, ``ws_rsp``
     - out, in
     - ``ws_req_t [1:0]`` (``WS_BANKS`` of 2), workspace writes, and one
       ``ws_rsp_t``, which the accumulator does not use
   * - ``sdf_basis_accum``
     - ``result``
     - out
     - ``accum_result_t``, held from ``done`` until the next ``start``
   * - ``sdf_solver``
     - ``accum_result``
     - in
     - energies and diagonal positions of the slot
   * - ``sdf_solver``
     - ``accum_ws_req``, ``accum_ws_rsp``
     - in, out
     - workspace port of the accumulator, ``ws_req_t [1:0]`` and one
       ``ws_rsp_t`` that answers a read on ``accum_ws_req[0]``
   * - ``sdf_solver``
     - ``build_ws_req``, ``build_ws_rsp``
     - in, out
     - workspace port of the LUT builder
   * - ``sdf_solver``
     - ``host_req``, ``host_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``, coefficient window
   * - ``sdf_solver``
     - ``engine_own``, ``swap``, ``rollback``
     - in
     - per branch, for the rules of the coefficient window and store
   * - ``sdf_solver``
     - ``coef_state``
     - out
     - ``coef_state_t`` per branch, which the sequencer adds to the
       readback (``eng_branch_stat_t``)
   * - ``sdf_solver``
     - ``normalized_error``
     - out
     - ``fp32_t``, ``eps`` of the last ``OP_SOLVE``, held until the next
       ``OP_SOLVE`` starts
   * - ``sdf_solver``
     - ``commit_fit``, ``fit_node``
     - in, out
     - fit node ``F`` of the slot, stored by ``OP_COMMIT``, and the
       stored ``F_b`` of every branch's current coefficients
   * - ``sdf_solver``
     - ``commit_held``, ``held_node``
     - in, out
     - held nodes ``H[j]`` of the last build, stored by ``OP_COMMIT``, and
       the stored ``H_b[j]`` of every branch's current coefficients
       (``sdf_pkg::lut_held_t``, 12 x 7 bits)
   * - ``sdf_lut_builder``
     - ``fit_node``, ``held_in``
     - in
     - fit node ``F`` of the build, which ``sdf_engine`` chooses, and the
       ``H_b[j]`` of the branch
   * - ``sdf_lut_builder``
     - ``clamped``, ``held_node``
     - out
     - number of clamped entries and held nodes ``H[j]`` of the last
       build, held from ``done`` until the next ``start``
   * - ``sdf_lut_builder``
     - ``ws_req``, ``ws_rsp``
     - out, in
     - ``ws_req_t``, ``ws_rsp_t``, reads of ``c_out``
   * - ``sdf_lut_builder``
     - ``bank_req``, ``bank_rsp``
     - out, in
     - ``mem_req_t``, ``mem_rsp_t``, steered by the top level to the
       engine port of the branch in ``start``

Capture read port
-----------------

``sdf_align`` is the only reader of the capture buffers during a slot. It
sends one ``sdf_pkg::cap_rd_req_t`` per clock at most and the capture unit
answers every request with ``valid`` high exactly ``CAP_READ_LATENCY`` (2)
clocks later, with no backpressure. Word ``w`` of a stream holds samples
``2w`` and ``2w + 1``.

.. list-table:: Capture read request and response
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Width
     - Meaning
   * - ``req.valid``
     - 1
     - read both streams in this clock
   * - ``req.buffer``
     - 1
     - capture buffer, as given in the start command
   * - ``req.ref_addr``
     - 12
     - word address in the reference stream
   * - ``req.obs_addr``
     - 12
     - word address in the observation stream
   * - ``rsp.valid``
     - 1
     - the words below answer the request of two clocks before
   * - ``rsp.ref_word``, ``rsp.obs_word``
     - 2 x 32 each
     - ``sdf_pkg::iq2_t`` words of the two streams

The capture unit must hold the buffer in its consuming state from the start
command of alignment until the sequencer releases it, and it must not write
it in that time. A request for a word at or beyond ``N / 2`` is an assertion
failure.

Sequencing and outcomes
-----------------------

Every unit has the same control interface. The sequencer sends
``sdf_pkg::eng_start_t`` with ``start`` high for one clock, naming the
branch, the capture buffer, the capture length in words and, for the
solver, the operation. The builder's start carries the operation that left
the coefficients in the workspace, ``OP_SOLVE`` in an adaptation slot and
``OP_LOAD`` in a build slot, and ``sdf_engine`` picks the builder's fit
node from it (see `LUT builder`_). The unit answers with
``sdf_pkg::eng_done_t``, ``done`` high for one clock with the outcome. A unit accepts a start only
while it is idle. ``cancel`` high for one clock stops the unit without a
``done``. A unit is idle from the clock of its ``cancel``. ``cancel`` is
used for a timeout, a trip or soft reset of the branch, and a cleared
adaptation enable.

Every unit reads ``sdf_pkg::eng_cfg_t`` from the sequencer's ``slot_cfg``,
a copy of the engine settings made in clock ``W`` of each adaptation or
build slot (see *Job sequencing and adaptation rules*, section Slot
sequence). The units of one slot therefore see the same basis table and
basis count, and a register write applies from clock ``W`` of the next
adaptation or build slot. A unit takes its settings, and the accumulator
the DPD lags of the branch, in the clock of ``start`` and holds them until
``done``.

.. list-table:: Outcome codes (``sdf_pkg::outcome_e``)
   :header-rows: 1
   :widths: 8 26 18 48

   * - Code
     - Name
     - Set by
     - Cause
   * - 0
     - ``OUTCOME_OK``
     - any
     - The step succeeded. For a whole slot, the bank swap was requested.
   * - 1
     - ``OUTCOME_ILL_CONDITIONED``
     - solver
     - A zero reference energy, a diagonal sum below the floor, or a
       Cholesky pivot below its fraction of the diagonal.
   * - 2
     - ``OUTCOME_DIVERGING``
     - solver, builder
     - The step exceeded its limit, a value was not finite, or a LUT entry
       at or below the fit node was clamped (see `LUT builder`_).
   * - 3
     - ``OUTCOME_ALIGN_WEAK``
     - alignment
     - The correlation peak is below the programmed quality, the inverse
       gain is outside its range, or the delay is ambiguous.
   * - 4
     - ``OUTCOME_ALIGN_EDGE``
     - alignment
     - The correlation peak lies on the first or last lag of the range.
   * - 5
     - ``OUTCOME_ERROR_GREW``
     - solver
     - The normalized error grew beyond the programmed ratio after the last
       swap, so the branch is rolled back.
   * - 6
     - ``OUTCOME_BAD_SETTINGS``
     - alignment
     - The basis count or the lag range does not fit the build or the
       capture length.
   * - 7
     - ``OUTCOME_COEF_INVALID``
     - sequencer
     - The branch's coefficients are invalid, so the slot was refused.
   * - 8
     - ``OUTCOME_NO_BUFFER``
     - sequencer
     - No capture buffer was free.
   * - 9
     - ``OUTCOME_CLIPPED``
     - capture
     - Too many observation samples at or above the clip level.
   * - 10
     - ``OUTCOME_LOW_POWER``
     - capture
     - Reference or observation power below the floor.
   * - 11
     - ``OUTCOME_TRIPPED``
     - sequencer
     - A trip or soft reset of the branch during the slot.
   * - 12
     - ``OUTCOME_CANCELLED``
     - sequencer
     - Adaptation of the branch was disabled during the slot.
   * - 13
     - ``OUTCOME_TIMEOUT``
     - sequencer
     - The slot ended before its work.
   * - 14
     - ``OUTCOME_OBS_INVALID``
     - capture
     - ``obs_valid`` was low in a clock of the capture.
   * - 15
     - ``OUTCOME_GAIN_CHANGED``
     - capture
     - The branch's protection gain left unity during the capture.

Codes 7 to 15 belong to the scheduler, capture and sequencer, and are listed
here so that one enumeration serves the whole engine. Only code 0 leads to a swap. While ``COMPARE_PENDING`` of the
branch is set, the sequencer treats outcomes 3, 4, 9 and 11 as divergence
and rolls the branch back, as *Job sequencing and adaptation rules* requires, and it
leaves the comparison pending after the capture outcomes that the outcome
table of *Job sequencing and adaptation rules* names.

Alignment
---------

Alignment runs once per slot on the first ``Na`` usable samples and then
serves the aligned stream to the accumulator on every pass. It finds the
delay in three steps. The envelope search finds the lag of the amplitude
correlation, the integer search picks the peak of the complex correlation
within one lag of it, and the fractional search interpolates around that
peak. A delay that the correlations cannot tell from a fringe is refused
as ambiguous rather than reported.

The feedback delay of a branch does not change while the radio runs, so
once it is known its fringes need not be resolved again. Each branch has a
held delay in eighths of a sample in ``ENG_BR_LAG`` (see *Interface
specification*, section Engine branch registers). You can write it from a
loop delay that you calibrated, and a slot of the branch that ends with
``OUTCOME_OK`` sets it while it is not valid. While it is valid, the
integer delay is the lag nearest the held delay, no side-peak check is
made, and the fractional search runs around that lag (see `Held delay`_).
A slot without a held delay whose step is refused on phase 7 of its lag
starts a probe of the next lag (see `Delay probe`_).

Usable samples
~~~~~~~~~~~~~~

The lag range has ``D_first = ENG_LAG.FIRST`` (0 to 255) and
``16 * ENG_LAG.BLOCKS`` lags (``BLOCKS`` 1 to 8), so
``D_last = D_first + 16 * BLOCKS - 1``. The usable samples are
``n = 3 .. 3 + Nu - 1`` with

.. code-block:: text

   Nu = N - D_last - 8
   Na = min(2048, Nu)

which keeps ``x(n - 3)`` and every observation sample that the
interpolation filter and the envelope filter read at any lag inside the
capture. The start command refuses with ``OUTCOME_BAD_SETTINGS`` when
``BLOCKS`` is 0 or above 8, when ``Nu < 512``, or when ``B`` is 0 or above ``CFG.max_basis``.
With ``N = 8192``, ``D_first = 0`` and 64 lags, the settings that the
figures below use, ``Nu`` is 8,121 and ``Na`` is 2,048. The reset value of
``ENG_LAG`` gives lags 48 to 111, because the observation trails the
reference by the block's own 62 samples from the DPD input to the DAC (see
*DPD and PA protection*) plus the delay of the DAC, the power amplifier and
the feedback receiver. It covers up to 48 samples outside the block and gives
``Nu = 8,073``. You must set ``FIRST`` so that the loop delay lies inside
the range and off its edges.

Envelope search
~~~~~~~~~~~~~~~

The complex correlation of two narrow carriers far apart has fringes at
the period of their spacing, and the fringes next to the true delay are
almost as high as the true peak. Their integer samples can be higher, so a
search of the complex correlation alone can settle one fringe off. The
amplitude does not carry the carriers' phases, and a short smoothing filter
removes most of the beat between them, so its correlation has one broad
peak at the true delay.

The unit forms the amplitude of every sample of both streams as the
accumulator does, and smooths it over eight samples:

.. code-block:: text

   a(n)  = min(floor(sqrt(s.i^2 + s.q^2)), 32767)       s = x(n) or y(n)
   ax(n) = (sum over k = -3 .. 4 of a_x(n + k)) >> 3
   ay(n) = (sum over k = -3 .. 4 of a_y(n + k)) >> 3
   V(D)  = (sum over n = 3 .. 3 + Na - 1 of ax(n) * ay(n + D)) >> 17

for every lag ``D`` of the range, 16 consecutive lags per pass over the
window. ``V`` is below 2^24. The envelope lag ``De`` is the lag with the
largest ``V``, the smallest lag on a tie. If ``De`` is ``D_first`` or
``D_last``, alignment ends with ``OUTCOME_ALIGN_EDGE``.

Integer delay
~~~~~~~~~~~~~

One pass forms the complex correlation

.. code-block:: text

   C(D) = sum over n = 3 .. 3 + Na - 1 of  conj(x(n)) * y(n + D)
   M(D) = (C.re >> 20)^2 + (C.im >> 20)^2

on 16 MAC lanes for the 16 lags from
``Dc = max(D_first, min(De - 7, D_last - 15))``. The integer delay ``D*``
is the lag with the largest ``M`` among ``De - 1``, ``De`` and ``De + 1``,
the smallest lag on a tie. If ``D*`` is ``D_first`` or ``D_last``,
alignment ends with ``OUTCOME_ALIGN_EDGE``.

The other lags of the pass are used only by the side-peak check. A lag
``D`` with ``1 <= |D - D*| <= 5`` is a side peak when ``D - 1`` and
``D + 1`` both lie in the pass and

.. code-block:: text

   M(D - 1) < M(D) >= M(D + 1)

The delay is ambiguous when some side peak has ``8 * M(D) >= 7 * M(D*)``.
Narrow carriers about 165 MHz or more apart put fringes of the complex
correlation within 4.5 samples of its peak, almost as high as the peak.
A lag of ``D*`` can lie half a sample from the true delay, so the check
reaches five lags.
The smoothing leaves part of their beat in the amplitude, so the envelope
lag can land on a fringe as well (for example with two 20 MHz carriers at
-100 and +100 MHz, whose fringes are 3.68 samples apart). The check
refuses such delays instead of settling on one fringe.

Held delay
~~~~~~~~~~

The sequencer copies ``EIGHTHS`` and ``VALID`` of ``ENG_BR_LAG`` of every
branch into ``slot_cfg.held_lag`` and ``PROBE`` into ``slot_cfg.held_probe``
with the other settings in clock ``W``, and the unit takes the copy of the
slot's branch at ``start``. ``held_probe`` is the first field of
``sdf_pkg::eng_cfg_t``, so the other fields keep their bit positions. When its ``VALID`` is set, with
``Hd = ENG_BR_LAG.EIGHTHS`` the held delay in eighths and
``Dh = (Hd + 4) >> 3`` the lag nearest it, alignment changes as follows:

- The envelope search runs as usual, but ``De`` is only reported. An
  envelope lag on an edge does not end alignment.
- If ``Dh`` is ``D_first`` or below, or ``D_last`` or above, alignment
  ends with ``OUTCOME_ALIGN_EDGE`` and the delay reads ``8 * Dh``.
- The integer pass runs on the lags from
  ``Dc = max(D_first, min(Dh - 7, D_last - 15))``, and ``D*`` is ``Dh``.
- No side-peak check is made. Instead of the envelope check of
  `Fractional delay`_, the delay is ambiguous if
  ``|8 * D* + p* - 4 - Hd| > 4``.

The fractional search, the quality check, the gain and the stream are the
same with and without a held delay, and so is the timing. ``held`` in the
result is set when alignment used a held delay.

The phases around ``Dh`` reach from ``8 * Dh - 4`` to ``8 * Dh + 3``
eighths, all within one sample of ``Hd``, so a fringe of a spaced pair, at
least 1.8 samples from the peak, cannot be picked. You must set ``Hd`` within 1/4 sample of the loop delay. A slot
that sets it writes its own ``delay_eighths``, which meets this wherever
the tolerances of `Accuracy`_ hold.

Delay probe
~~~~~~~~~~~

The phases of ``D*`` reach only ``D* + 3/8``. A loop delay whose fraction
lies just above one half can still be found on the lower lag, for example
when a negative first memory tap of the PA pulls the correlation peak
early, and it is then reported at ``D* + 3/8``, up to 1/4 sample off. The
correlation cannot tell such a capture from a sound one. A parabola
through ``M(D - 1)``, ``M(D)`` and ``M(D + 1)`` puts the peak of the loop PA
models with the sound delay ``D + 3/8`` at ``D + 0.41`` to ``D + 0.44``, and
that of a loop delay of ``D + 0.575`` with a first memory tap of
-0.08 + 0.03j at ``D + 0.45``.
The solve tells them apart. The DPD basis takes up the PA's memory taps,
so its step grows with the distance from the loop delay itself, and the
reset ``ENG_STEP_LIMIT`` refuses a step 1/4 sample off. Without a held
delay such a branch is refused in every slot and never learns one.

The delay probe moves the search to the next lag after such a refusal,
with no change to the search. When a slot without a held delay ends with
``OUTCOME_DIVERGING`` from the solver and its delay lies on phase 7
(``p* = 7``), the register file sets a probe delay of ``8 * D* + 4``
eighths with ``PROBE`` set in ``ENG_BR_LAG``. ``Dh`` is then ``D* + 1``, and
the next slot of the branch that reaches clock ``W`` searches the phases
from ``D* + 1/2`` to ``D* + 11/8``. That slot is the probe slot. Its
alignment is the one of `Held delay`_, and its solve is refused unless its
step is also at most a quarter of the refused slot's step (see `Update and
step limit`_). A probe slot that ends with ``OUTCOME_OK`` sets the held
delay to its own ``delay_eighths`` and sets ``PROBED``. Every other outcome
clears the held delay, so the next slot searches without one again.
*Interface specification*, section Engine branch registers, gives the
clocks and priorities of these changes.

The probe slot is judged against the refused slot because both see the
same drive, while the step of one delay error changes by up to a factor
of 4 with the drive (*Job sequencing and adaptation rules*, section Step
limit and drive level). The step grows about as the square of the delay
error, so a quarter of the refused step passes a probe delay that is about
half as far from the loop delay as the refused one. A step refused because
the observation was compressed changes little when the delay moves by one
eighth, so its probe slot is refused.

A refusal on phase 7 of ``D_last - 1`` starts no probe, because ``Dh`` would
be ``D_last`` and the probe slot would end with ``OUTCOME_ALIGN_EDGE``.
Phase 0 needs no probe, because a delay found on the upper lag at
``D* - 1/2`` is at most 1/8 sample from the loop delay. On the loop PA
models the reset limit passes the steps of sound captures, so no probe
starts there on sound captures, and the delay does not move. A branch with a held
delay, a written one included, starts no probe.

A held delay that a probe slot sets can be 1/8 sample late when the
refused slot's observation was compressed and the probe slot's was sound,
and the window around ``Dh`` then never reaches the loop delay again.
``PROBED`` shows such a delay, and you can clear ``VALID`` to have the next
successful slot find the delay afresh.

Fractional delay
~~~~~~~~~~~~~~~~

The last search pass correlates ``x`` with eight interpolated phases of ``y``
around ``D*``. Phase ``p`` (0 to 7) estimates the observation at
``n + D* + d`` with ``d = (p - 4) / 8``:

.. code-block:: text

   yf_p(n) = (sum over k = -3 .. 4 of h[p][k] * y(n + D* + k) + 16384) >> 15
   C_p     = sum over n of  conj(x(n)) * yf_p(n)
   M_p     = (C_p.re >> 20)^2 + (C_p.im >> 20)^2

for I and Q separately, over the same window. ``yf`` fits 17 bits because
the absolute taps of every phase sum to less than 1.71. The same pass forms
``Ex = sum |x(n)|^2`` and ``Ey = sum |y(n + D*)|^2`` on two more lanes.
The fractional phase ``p*`` is the one with the largest ``M_p``, the
lowest ``p`` on a tie, and the delay reported in eighths of a sample is
``8 * D* + p* - 4``. The delay is also ambiguous if it lies more than
one sample from the envelope lag (``|8 * D* + p* - 4 - 8 * De| > 8``),
because the complex correlation has then settled on a fringe that the
envelope does not support. No phase lies half a
sample above ``D*``, so a delay whose fraction is just above one half,
found with ``D*`` the lower integer, is reported at ``D* + 3/8`` (see
`Accuracy`_ and `Delay probe`_).

.. list-table:: Interpolation taps ``h[p][k]`` (Q1.15)
   :header-rows: 1
   :widths: 8 11 11 11 11 11 11 11 11

   * - ``p``
     - ``k = -3``
     - ``-2``
     - ``-1``
     - ``0``
     - ``1``
     - ``2``
     - ``3``
     - ``4``
   * - 0
     - 828
     - -3728
     - 18351
     - 22079
     - -6775
     - 2815
     - -1017
     - 215
   * - 1
     - 699
     - -3073
     - 13210
     - 26739
     - -6786
     - 2762
     - -1002
     - 219
   * - 2
     - 490
     - -2115
     - 8220
     - 30243
     - -5689
     - 2253
     - -818
     - 184
   * - 3
     - 243
     - -1036
     - 3727
     - 32304
     - -3411
     - 1305
     - -473
     - 109
   * - 4
     - 0
     - 0
     - 0
     - 32768
     - 0
     - 0
     - 0
     - 0
   * - 5
     - -207
     - 861
     - -2781
     - 31615
     - 4381
     - -1515
     - 542
     - -128
   * - 6
     - -352
     - 1462
     - -4538
     - 28959
     - 9461
     - -3041
     - 1074
     - -257
   * - 7
     - -425
     - 1760
     - -5297
     - 25046
     - 14878
     - -4341
     - 1510
     - -363

Each phase is a least-squares fit of the delay ``d`` over the band that the
composite can occupy, ``|f|`` up to 230 MHz (0.312 of the sample rate),
with a weight of 0.001 on the rest of the band up to Nyquist. The fit
holds the sum of the taps at one. The taps are then rounded to Q1.15, and
the largest tap of each phase is corrected so that every phase sums to
exactly 32768. Phase 4 is the identity, so
``C_4 = C(D*)``. The table is generated by ``scripts/gen_align_taps.py``,
but the table above is the definition.

The script measured these figures of the rounded taps over ``|f|`` up to
230 MHz. The delay errors are the largest differences from ``d``. Above
the band, from 230 MHz to Nyquist, the table gives the least gain and the
largest phase error against the ideal delay. The largest gain there is
1.0002 (phase 3).

.. list-table:: Interpolator figures
   :header-rows: 1
   :widths: 6 10 11 11 13 13 10 12 14

   * - ``p``
     - ``d``
     - Gain, least
     - Gain, most
     - Phase delay error
     - Group delay error
     - Sum of ``|h|``
     - Gain above the band, least
     - Phase error above the band (rad)
   * - 0
     - -0.500
     - 0.990623
     - 1.003225
     - -0.01010
     - +0.08214
     - 1.7031
     - 0.3050
     - 1.5708
   * - 1
     - -0.375
     - 0.993248
     - 1.002194
     - -0.00809
     - +0.09503
     - 1.6629
     - 0.6264
     - 1.1781
   * - 2
     - -0.250
     - 0.996653
     - 1.001715
     - -0.00516
     - +0.08007
     - 1.5262
     - 0.8655
     - 0.7854
   * - 3
     - -0.125
     - 0.998769
     - 1.001068
     - -0.00220
     - +0.04339
     - 1.3003
     - 0.9948
     - 0.3927
   * - 4
     - +0.000
     - 1.000000
     - 1.000000
     - +0.00000
     - +0.00000
     - 1.0000
     - 1.0000
     - 0.0000
   * - 5
     - +0.125
     - 0.998754
     - 1.001288
     - +0.00150
     - -0.03314
     - 1.2827
     - 0.8819
     - 0.3927
   * - 6
     - +0.250
     - 0.997233
     - 1.002513
     - +0.00156
     - -0.04398
     - 1.4998
     - 0.6555
     - 0.7854
   * - 7
     - +0.375
     - 0.995485
     - 1.003654
     - +0.00116
     - -0.03000
     - 1.6364
     - 0.3490
     - 1.1781

The gains of the phases differ by at most 0.95% (0.082 dB) at any one
frequency of the band, and by less than 0.48% below 50 MHz. The largest
differences lie near the band edge.

The phase with the largest ``M_p`` is the nearest one only if the gains of
the phases at the frequencies of ``x`` differ by less than the fall of the
correlation over a fraction of a sample. That fall grows with the square
of the RMS bandwidth of ``x`` about its centroid, so the search resolves an
eighth of a sample for wide composites but not for a single narrow carrier.

The sweep of the script (``scripts/gen_align_taps.py --sweep``) searched
384 delays of every plan below, on a 1/32-sample grid at integer delays of
12 to 17 and 37 to 42 in a range of lags 0 to 63. ``x`` was at -12 dBFS
RMS, with channel gains of 0.5 to 1 at random phases, 30 dB SNR and a
window of 2,048 samples. Each plan is flat noise with equal power in every
carrier. The side peak is the largest local peak of the normalized
autocorrelation magnitude ``|r(t)|`` at lags 1 to 4.5, and ``|r(1/2)|`` is
its value half a sample from zero. No delay was refused on an edge, and
every refused delay was ambiguous. The last two columns count the delays
that were not refused.

.. list-table:: Search on flat noise carriers
   :header-rows: 1
   :widths: 30 12 10 10 10 14 14

   * - Carriers, offset and bandwidth in MHz
     - RMS bandwidth (MHz)
     - Side peak
     - ``|r(1/2)|``
     - Refused
     - Delays outside 1/8 sample
     - Largest delay error
   * - -180/100, -70/20, 40/50, 170/100
     - 131.6
     - 0.191
     - 0.850
     - 0
     - 0
     - 0.125
   * - -150/20, -50/50, 50/20, 150/50
     - 112.3
     - 0.264
     - 0.889
     - 0
     - 0
     - 0.125
   * - -180/100, -80/100
     - 57.4
     - 0
     - 0.970
     - 0
     - 0
     - 0.125
   * - 0/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.125
   * - 170/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.125
   * - 100/80
     - 22.6
     - 0
     - 0.995
     - 0
     - 36
     - 0.188
   * - -130/50
     - 14.1
     - 0
     - 0.998
     - 0
     - 229
     - 0.500
   * - -70/20
     - 5.7
     - 0
     - 1.000
     - 25
     - 271
     - 1.063
   * - -100/50, 100/50
     - 101.0
     - 0.906
     - 0.909
     - 166
     - 0
     - 0.063
   * - -100/20, 100/20
     - 100.2
     - 0.984
     - 0.910
     - 384
     - 0
     - none
   * - -138.24/20, 138.24/20
     - 138.4
     - 0.992
     - 0.831
     - 352
     - 0
     - 0.031
   * - -150/100, 150/100
     - 152.7
     - 0.839
     - 0.797
     - 112
     - 0
     - 0.063
   * - -200/20, 200/20
     - 200.1
     - 0.996
     - 0.658
     - 384
     - 0
     - none

The first five plans meet the conditions of the alignment tolerances
under `Accuracy`_. The next three fail only the RMS bandwidth and meet the
wider tolerance given there. The last five fail only the side-peak
condition, with their fringes within 4.5 samples, and every delay that
was not refused lies within 1/8 sample. In the five plans that meet every
condition, the gain magnitude stayed within 0.93% and the phase within
0.0125 rad, with the phase turned as the tolerance table describes. The
sweep of the pair of 20 MHz carriers at -100 and +100 MHz on eight more
seeds (``--seed 2`` to ``--seed 9``) refused 3,070 of 3,072 delays and
found the other two within 1/8 sample. With ``--held`` the sweep searches
around a held delay equal to the true delay rounded to eighths (see `Held
delay`_). Every delay of the five spaced pairs was then found, none more
than 1/16 sample off, and the plans that meet every condition stayed
within 1/8 sample. The single 20 MHz carrier was refused at 156 delays and
found up to 0.53 sample off at the others.

Quality
~~~~~~~

With ``Q = ENG_QUALITY`` (Q0.16), alignment ends with ``OUTCOME_ALIGN_WEAK``
unless

.. code-block:: text

   M_p* * 2^16  >=  Q * (Ex >> 20) * (Ey >> 20)

which asks for a squared normalized correlation of at least ``Q / 65536``
at the fractional peak. The edge checks come first, so a peak on the edge
reports the edge.

When the quality check passes but the delay is ambiguous (the side-peak
check of `Integer delay`_, the envelope check of `Fractional delay`_ or
the check of `Held delay`_), alignment ends with ``OUTCOME_ALIGN_WEAK``
and sets ``ambiguous`` in the result, whatever the inverse gain. This refusal comes in the same clock as a quality refusal. It is
outcome 3 like any other alignment refusal, so during a trial it counts as
divergence (see *Job sequencing and adaptation rules*, section Divergence
that blocks its own detection).

Gain and inverse gain
~~~~~~~~~~~~~~~~~~~~~

The complex gain of the observation is ``G = C_p* / Ex``. The unit needs
``1 / G = Ex * conj(C_p*) / |C_p*|^2`` and computes it in FP32 without a
divide, with ``recip`` the reciprocal of `Reciprocal and reciprocal square
root`_:

.. code-block:: text

   cr = fp32(C_p*.re)    ci = fp32(C_p*.im)    ex = fp32(Ex)
   m  = fl(fl(cr * cr) + fl(ci * ci))
   f  = fl(ex * recip(m))
   g.re = fl(cr * f)
   g.im = -fl(ci * f)

The inverse gain is then put into block floating point. With ``E`` the
unbiased exponent of the larger of ``|g.re|`` and ``|g.im|``, the shift is
``S = 16 - E`` and the mantissas are

.. code-block:: text

   gi = clamp(round_even(g.re * 2^S), -131072, 131071)
   gq = clamp(round_even(g.im * 2^S), -131072, 131071)

If ``S`` falls outside 0 to 63, or ``m`` is zero, alignment ends with
``OUTCOME_ALIGN_WEAK``. The inverse gain is not kept for an ambiguous
delay. ``g``, ``gi``, ``gq``, ``S``, the delay, ``De``, ``held`` and
``ambiguous`` are kept in ``sdf_pkg::align_result_t``, and every field
but ``gi``, ``gq`` and ``S`` is read back per branch.

Aligned stream
~~~~~~~~~~~~~~

On each pass request from the accumulator the unit streams the ``Nu``
usable samples in order, one per clock without gaps, as
``sdf_pkg::aligned_t`` with ``first`` on sample 3 and ``last`` on the final
one. For each sample

.. code-block:: text

   t.i  = yf.i * gi - yf.q * gq            yf = yf_p*(n)
   t.q  = yf.i * gq + yf.q * gi
   ya   = clamp((t + ((1 << S) >> 1)) >> S, -131072, 131071)
   e(n) = clamp(x(n) - ya, -131072, 131071)

for each part, so ``e`` is an 18-bit value on the scale of ``x``. The first
sample of a pass follows the pass request by at most 16 clocks.

The unit reports ``done`` with ``OUTCOME_OK`` only when the first sample of
the stream is waiting at its output, so a request right after ``done`` is
answered in the next clock. From then on it serves pass requests until the
next ``start`` or ``cancel``, and it accepts a ``start`` in that time as if
it were idle. Between passes it reads the capture again from sample 3 and
holds the first sample of the next pass at the output. A pass request
while a pass is streaming is an assertion failure.

Refusals and the result
~~~~~~~~~~~~~~~~~~~~~~~

Besides the settings of `Usable samples`_, the start command refuses a
capture longer than ``CFG.max_capture``. A refusal of the settings comes 2
clocks after ``start`` and reads nothing from the capture.

``result`` changes only in the clock of ``done``. Its fields after each
outcome are:

.. list-table:: Alignment result after each outcome
   :header-rows: 1
   :widths: 24 20 22 22 12

   * - Outcome
     - ``delay_eighths``
     - ``inv_gain_re``, ``inv_gain_im``
     - ``inv_gain_i``, ``inv_gain_q``, ``inv_gain_shift``
     - ``ambiguous``
   * - ``OUTCOME_OK``
     - ``8 * D* + p* - 4``
     - ``g``
     - ``gi``, ``gq``, ``S``
     - 0
   * - ``OUTCOME_ALIGN_WEAK`` by the quality check or the inverse gain
     - ``8 * D* + p* - 4``
     - ``g`` if the quality check passed and ``m`` is not zero, else zero
     - zero
     - 0
   * - ``OUTCOME_ALIGN_WEAK`` for an ambiguous delay
     - ``8 * D* + p* - 4``
     - zero
     - zero
     - 1
   * - ``OUTCOME_ALIGN_EDGE`` from the envelope search
     - ``8 * De``
     - zero
     - zero
     - 0
   * - ``OUTCOME_ALIGN_EDGE`` from a held delay with ``Dh`` on or beyond
       an edge
     - ``8 * Dh``
     - zero
     - zero
     - 0
   * - ``OUTCOME_ALIGN_EDGE`` from the integer search
     - ``8 * D*``
     - zero
     - zero
     - 0
   * - ``OUTCOME_BAD_SETTINGS``
     - zero
     - zero
     - zero
     - 0

``envelope_lag`` holds ``De`` after every outcome but
``OUTCOME_BAD_SETTINGS``, after which it and ``held`` are zero, and
``held`` is set after every other outcome of an alignment that took a
valid held delay. An
ambiguous delay is reported as ambiguous even when the inverse gain is out
of range. A ``cancel`` leaves the result of the last ``done``.

Implementation
~~~~~~~~~~~~~~

Every pass reads the reference from sample 3 and the observation from the
first sample it needs, one word of each stream per request, and queues up
to 16 samples of each stream. An envelope pass starts both streams three
samples earlier. The queues feed one sample pair per clock into two
16-sample lines. In an envelope pass both streams first go through an
amplitude and smoothing pipeline, and the lines hold ``ax`` and ``ay`` as
real samples. In an envelope or integer pass each lane multiplies the
oldest reference sample with one tap of the observation line. In the
fractional pass the interpolator forms all eight phases from eight taps of
the line, the first eight lanes correlate them, and two energy
accumulators run beside them. The peak search walks the sums of a pass one
lane per clock. The walk of an envelope block runs while the next block
runs, but the walks of the last envelope block and of the integer pass
come before the next pass, because it needs their peak. In the integer
pass the search walks the lags from ``De - 7`` to ``De + 7`` that lie in
the pass and keeps their ``M`` for the side-peak check, which takes three
more clocks. The timing bound below covers these walks. With a held delay
the walk and the side-peak step still run, around ``Dh`` instead of
``De``, and their result is not used. The inverse gain is formed in
one pipeline of the FP32 units, about 40 clocks long.

The aligned stream runs through the same line and interpolator, then the
gain, rounding and subtraction. While no pass is requested, the whole
pipeline from the queues to the output stops with the first sample of the
next pass at the output.

Timing
~~~~~~

An envelope pass takes at most ``Na + 64`` clocks and the integer and
fractional passes ``Na + 32`` each, and the gain, inverse gain and checks
take at most 200 clocks after the fractional pass. Alignment therefore
takes at most ``BLOCKS * (Na + 64) + 2 * (Na + 32) + 200`` clocks, 12,808
at default settings, with or without a held delay.

The smoke test (``make test TEST_ARGS="-k align_smoke"``) measured these
times from ``start`` to ``done`` on PA-model captures:

.. list-table:: Measured alignment times
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Case
     - ``N``
     - ``BLOCKS``
     - ``Na``
     - Clocks
     - Bound
   * - Default settings, lags 0 to 63
     - 8,192
     - 4
     - 2,048
     - 12,649
     - 12,808
   * - Lags 0 to 63
     - 2,048
     - 4
     - 1,977
     - 12,223
     - 12,382
   * - Lags 8 to 39
     - 2,048
     - 2
     - 2,001
     - 8,271
     - 8,396
   * - Lags 0 to 47
     - 2,048
     - 3
     - 1,993
     - 10,279
     - 10,421
   * - Edge refusal by the envelope search, lags 13 to 28
     - 2,048
     - 1
     - 2,012
     - 2,082
     - 6,364

A refusal by the quality check, the inverse gain or an ambiguous delay
takes 24 clocks less than a successful alignment, because ``done`` does
not wait for the first aligned sample.

Basis and correlation accumulator
---------------------------------

Basis terms
~~~~~~~~~~~

Basis term ``t`` (0 to ``B - 1``) is the entry ``ENG_BASIS[t]``, which names
a DPD branch term ``j`` (0 to 11) and a power ``k`` (0 to 7). The branch's
lags ``m_j`` and ``l_j`` come from its ``BR_DPD_LAG[j]``. The amplitude is
the one the actuator uses, clamped to 15 bits, and the power is formed by
repeated rounded products:

.. code-block:: text

   a(n)   = min(floor(sqrt(x.i^2 + x.q^2)), 32767)     of x(n - l_j)
   p_0    = 131072
   p_k    = (p_(k-1) * a + 16384) >> 15                 k = 1 .. 7
   phi_t(n) = (x(n - m_j) * p_k + 65536) >> 17          I and Q separately

``p_k`` is the power ``(a / 32768)^k`` in Q1.17, and ``phi_t`` fits 16 bits.
A term with ``k = 0`` is exactly ``x(n - m_j)``. A term with ``j`` above 11
is zero for every sample, because the branch has no lags for it. A basis
table that names one ``(j, k)`` pair twice, or ``j`` above 11, therefore
gives a singular matrix that the solver refuses.

Summed samples
~~~~~~~~~~~~~~

The aligned stream begins at sample 3, so ``x(0)`` to ``x(2)`` never reach
the accumulator, and the lagged values of the first three stream samples
are unknown to it. The accumulator uses the first three samples of every
pass only to fill its lag lines. Every sum below, the energies included,
runs over the ``Nu - 3`` samples ``n = 6 .. Nu + 2``, so every lag of every
summed sample comes from the same pass. A reference model must leave out
the same three samples.

Sums
~~~~

Every lane of the accumulator forms ``S = sum over n = 6 .. Nu + 2 of
conj(a(n)) * b(n)`` exactly, for one pair ``(a, b)``. The list of sums, in
order of the sum index ``q``, is:

.. list-table:: Accumulated sums
   :header-rows: 1
   :widths: 30 30 40

   * - Index ``q``
     - Sum
     - Pair ``(a, b)``
   * - ``0 .. G - 1``, ``G = B (B + 1) / 2``
     - ``R[i][j]``, ``i <= j``, row by row
     - ``(phi_i, phi_j)``
   * - ``G .. G + B - 1``
     - ``r[i]``
     - ``(phi_i, e)``
   * - ``G + B .. G + 2B - 1``
     - ``h[t]``
     - ``(x, phi_t)``
   * - ``G + 2B``
     - ``Ex``
     - ``(x, x)``
   * - ``G + 2B + 1``
     - ``Ee``
     - ``(e, e)``

Pass ``s`` gives lane ``l`` the sum ``q = 32 s + l``, and lanes past the
last sum are idle. The pass count is ``ceil((G + 2B + 2) / 32)``, which is
2 at 8 terms, 11 at 24 terms and 29 at 40 terms. ``R`` and ``r`` form the
normal equations ``Phi^H Phi delta = Phi^H e``. ``h`` is used only by the
linear gain hold.

``Ex`` and ``Ee`` are formed by two separate unsigned accumulators that run
on every pass, so the lanes that the list gives them stay idle. They still
count in the pass count above.

Widths and overflow
~~~~~~~~~~~~~~~~~~~

Every part of ``phi`` and ``x`` is at most 32,768 in magnitude and every
part of ``e`` at most 131,072, so one product part is at most ``2^31`` for
``R``, ``h`` and ``Ex`` and ``2^33`` for ``r`` and ``Ee``. A capture of at
most 8,192 samples adds at most ``2^13`` products, so the sums stay within
``2^44`` and ``2^46``. The accumulators are 48 bits signed for the complex
sums and 50 bits unsigned for the energies, so no capture of any content can
overflow them.

Pass sequence
~~~~~~~~~~~~~

The accumulator raises ``pass_request`` for one clock and then takes the
``Nu`` samples of the pass from ``sdf_align``. It raises the request for
the next pass in the clock after the last sample of the current pass is on
``stream``. Alignment must send the first sample of a pass at least one
clock after the clock of its request, and at most 16 clocks after it.

The first request goes out in the clock after an accepted ``start``. A
refused ``start`` raises no request.

A sample reaches the operand selects of the lanes 27 clocks after the
clock in which it is on ``stream``. Every lane selects its operands
``(a, b)`` from registers that switch, all at once, for the first sample
of a pass. The selects of the next pass are filled beforehand into a
shadow copy, two lanes per clock, in 16 clocks. The fill for the first
pass runs from the clock after ``start``, and the fill for each later pass
from the clock in which the first sample of the current pass reaches the
selects. A stream sample outside a pass, a gap inside a pass, a first
sample in the clock after a last one and a request after a refused
``start`` are assertion failures.

Results
~~~~~~~

At the end of each pass the lanes convert their sums to FP32, unscaled, and
write them into the workspace, ``R[i][j]`` at address ``q``, ``r[i]`` at
``820 + i`` and ``h[t]`` at ``980 + t``. ``Ex`` and ``Ee`` stay integers in
``sdf_pkg::accum_result_t``, together with the bit position ``L_i`` of the
leading one of every integer diagonal sum ``R[i][i]`` (0 for a zero sum).
The solver's scaling exponent is ``k_i = floor(L_i / 2)``.

The result also holds the peak node ``K`` (``peak_node``) of the stream
samples ``x(n)``, ``n = 3`` to ``Nu + 2``:

.. code-block:: text

   K = max over n of  min(floor(sqrt(x.i^2 + x.q^2)), 32767) >> 9

``K`` is the LUT index that the actuator forms for the largest amplitude
of the slot's data. The first three and the last ``D_last + 5`` samples of
the capture are not in the stream and do not count.

The sums of a pass are written while the next pass streams, and those of
the last pass after its final sample. They go out in pairs of lanes
``(2p, 2p + 1)``, which hold the sums ``q`` and ``q + 1`` for an even
``q``. Both words of a pair are written in one clock, ``q`` on
``ws_req[0]`` and ``q + 1`` on ``ws_req[1]``, unless their addresses have
the same bit 0 and therefore fall in one workspace bank. Such a pair takes
two clocks, ``q`` on ``ws_req[0]`` first and ``q + 1`` on ``ws_req[1]`` in
the next clock. This happens only where ``R`` meets ``r`` with ``G`` odd
and where ``r`` meets ``h`` with ``G`` even and ``B`` odd. A pair whose
second sum has no workspace word writes ``q`` on ``ws_req[0]`` in one
clock, and the write-out of a pass stops after its last word. The
workspace therefore sees the addresses in the order of ``q``.

Every word of ``R``, ``r`` and ``h`` is written exactly once in an
accumulation (``G + 2B`` writes), and no other address is written. A
reader must not rely on the clock of a single write, only on every word
being written by the clock of ``done``. The conversion rounds once to
nearest even, and a zero sum is written as ``+0`` in both parts. ``L_i`` for ``i`` from ``B`` to 39 is 0. ``result``
changes only in the clock of ``done``.

Start and cancel
~~~~~~~~~~~~~~~~

The accumulator takes ``B``, the basis table and the branch's lags in the
clock of ``start``. A start with ``B`` of 0 or above ``CFG.max_basis`` ends
in the next clock with ``OUTCOME_BAD_SETTINGS``, writes nothing and sets
``result`` to zero, ``K`` included. Every other accumulation ends with
``OUTCOME_OK``. From the clock after ``cancel`` the accumulator writes no word and raises
no request, and it keeps the ``result`` of its last ``done``.

Timing
~~~~~~

The allowance is ``Nu + 40`` clocks per pass, so an accumulation may take
``passes * (Nu + 40)`` clocks, 89,771 at default settings.

With ``d_s`` the clocks from the request of pass ``s`` to its first sample
and ``P`` the clocks in which the last pass writes (its pairs, counting
two for a pair in one bank, and 1 if the last pass writes no word),
``done`` comes exactly

.. code-block:: text

   sum over s of (Nu + d_s)  +  P + 37

clocks after the clock of ``start``, which is ``P + 37`` clocks after the
last sample of the last pass. When the last pass writes a word, ``done``
is one clock after the last write. Only at 9 terms does the last pass hold
no word (its only sum is ``Ee``), and the last write then comes in the
pass before it.

With every ``d_s`` at most 16 this stays within ``passes * (Nu + 40)``
for every ``B`` from 6 to 40, with 1 clock to spare at 8 terms. An accumulation of 1
to 5 terms has one pass and takes ``Nu + d + P + 37`` clocks, with ``P``
of 3, 5, 7, 9 and 14. It therefore exceeds the allowance by ``d + P - 3``
clocks at every ``d``, by 1 to 12 clocks at ``d = 1`` and 16 to 27 at
``d = 16``. The smoke test (``make test TEST_ARGS="-k basis_accum"``)
measures these counts, with one ``d`` for every pass:

.. list-table:: Measured accumulation time
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Case
     - ``Nu``
     - ``d``
     - Clocks
     - ``passes * (Nu + 40)``
   * - 8 terms, 2 passes
     - 1,001
     - 16
     - 2,081
     - 2,082
   * - 24 terms, 11 passes
     - 8,121
     - 16
     - 89,558
     - 89,771
   * - 12 terms, 4 passes
     - 512
     - 1
     - 2,092
     - 2,208

Solver
------

The solver runs one of four operations. ``OP_SOLVE`` is the slot's solve
and update. ``OP_LOAD`` copies the current coefficients of the branch into
the workspace for a software build. ``OP_COMMIT`` stores the built
coefficients as the branch's current ones, and ``OP_ROLLBACK`` returns to
the previous ones.

The solver is a sequencer around one complex FP32 pipeline. Each issue
reads one workspace or store word, scales it by its power of two, multiplies
it with a second operand in four FP32 multipliers, combines the products in
two adders and adds the result to one of 42 complex accumulators in two more
adders. A separate pair of multipliers scales a complex value by a real one
(the ``w`` of a row, ``mu`` and the gain factors), and the reciprocal and
reciprocal square root units serve the scalar steps. Results reach the
workspace only as writes issued by the sequencer.

Floating-point rules
~~~~~~~~~~~~~~~~~~~~

Every FP32 operation of the solver follows *Conventions*, with these
details, which a bit-true model must share:

* A result is rounded as IEEE 754 rounds it with subnormals, and a result
  whose magnitude is then below ``2^-126`` is replaced by zero of its sign.
  A model can therefore compute in float32 and flush afterwards.
* A subnormal operand, including a register value, acts as zero of its
  sign.
* An exact cancellation gives ``+0``, and ``-0 + -0`` gives ``-0``.
* Every NaN result is ``0x7FC00000``.
* Comparisons follow IEEE 754 after operands are flushed, so ``+0`` equals
  ``-0`` and any comparison with a NaN is false.
* Scaling by a power of two (``2^-k`` on reading ``R`` and ``r``, on
  ``delta`` and at the end of ``recip``) changes only the exponent, and it
  gives zero of the sign when the result would fall below ``2^-126``.

Checks before the solve
~~~~~~~~~~~~~~~~~~~~~~~

In this order:

#. ``Ex = 0`` ends with ``OUTCOME_ILL_CONDITIONED``.
#. The normalized error ``eps = fl(fp32(Ee) * recip(fp32(Ex)))`` is
   recorded for the branch. If the branch's comparison is pending (the last
   swap installed a table built by the engine) and
   ``eps > fl(ENG_ERR_RATIO * eps_ref)``, the solve ends with
   ``OUTCOME_ERROR_GREW``, and the sequencer rolls the branch back. Otherwise
   the comparison is no longer pending.
#. A diagonal sum ``R[i][i] < 2^ENG_DIAG_FLOOR`` for any ``i`` ends with
   ``OUTCOME_ILL_CONDITIONED``. This refuses silent and very low-power
   terms before any arithmetic on them.

``eps_ref`` is the ``eps`` of the slot whose table is active, and it is
stored when that slot commits.

The solver decides check 3 from ``L_i < ENG_DIAG_FLOOR`` for ``i`` below
``B``, and it also reads every diagonal word ``R[i][i]`` from the workspace
and refuses a zero one. The second test matters only at a floor of 0,
where ``L_i = 0`` cannot tell a zero sum from a sum of 1. The comparison
of check 2 is no longer pending as soon as check 2 passes, so a solve that
check 3 refuses has cleared ``COMPARE_PENDING``. ``normalized_error``
reads zero after a solve that check 1 ended.

Scaling and conversion
~~~~~~~~~~~~~~~~~~~~~~

Each row and column ``i`` is scaled by ``s_i = 2^-k_i``, so the scaled
diagonal ``R[i][i] * 2^(-2 k_i)`` lies in the range 1 to 4. The solver
applies the scaling when it reads an entry, by subtracting ``k_i + k_j``
(or ``k_i`` for ``r``) from the exponent of the stored FP32 value and
flushing a result below ``2^-126`` to zero. Because the factor is a power of
two, this equals rounding the exactly scaled integer once. The system
solved is

.. code-block:: text

   A = S R S + lambda I        b = S r        A delta' = b        delta = S delta'

with ``lambda = ENG_LAMBDA`` on the scaled diagonal. The diagonal of ``A``
is ``fl(R'[i][i] + lambda)``, and the imaginary part of a diagonal entry is
taken as zero.

Cholesky decomposition
~~~~~~~~~~~~~~~~~~~~~~

The solver computes the upper factor ``U`` with ``A = U^H U`` in place,
row by row. For ``j = 0 .. B - 1``:

.. code-block:: text

   a0 = A[j][j]
   d  = a0
   for k = 0 .. j - 1:
       d = fl(d - fl(fl(U[k][j].re * U[k][j].re) + fl(U[k][j].im * U[k][j].im)))
   refuse unless d > 0 and d >= fl(ENG_PIVOT * a0)
   w = rsqrt(d)
   for i = j + 1 .. B - 1:
       s = A[j][i]
       for k = 0 .. j - 1:
           s = s - conj(U[k][j]) * U[k][i]
       U[j][i] = (fl(s.re * w), fl(s.im * w))
   store w in place of U[j][j]

A refusal ends the solve with ``OUTCOME_ILL_CONDITIONED``, which also
covers a rank-deficient basis. A pivot ``d`` that is infinite is refused
too, which can happen only with an infinite or very large ``ENG_LAMBDA``.
Only the inverse ``w`` of each diagonal entry is kept, because both
substitutions multiply by it. The hardware may interleave the sums of
different ``i`` to fill its pipeline, but each sum runs over ``k`` in
ascending order as written.

Substitution
~~~~~~~~~~~~

Forward substitution solves ``U^H z = b`` and back substitution
``U delta' = z``:

.. code-block:: text

   for i = 0 .. B - 1:
       s = b[i]
       for k = 0 .. i - 1:
           s = s - conj(U[k][i]) * z[k]
       z[i] = (fl(s.re * w_i), fl(s.im * w_i))

   for i = B - 1 down to 0:
       s = z[i]
       for k = B - 1 down to i + 1:
           s = s - U[i][k] * delta'[k]
       delta'[i] = (fl(s.re * w_i), fl(s.im * w_i))

The order of ``k`` is part of the definition. Finally ``delta[i] =
delta'[i] * 2^-k_i`` by exponent, with flush to zero.

The solver writes the scaled step ``delta'[i]`` to workspace address
``900 + i`` and ``z[i]`` to ``860 + i``. The update forms ``delta[i]`` when
it reads the word.

Update and step limit
~~~~~~~~~~~~~~~~~~~~~

With ``mu = ENG_MU``, ``c`` the branch's current coefficients and
``recip(fp32(Ex))`` the reciprocal that check 2 formed:

.. code-block:: text

   n2 = 0
   for t = 0 .. B - 1:
       n2 = fl(n2 + fl(fl(delta'[t].re * delta'[t].re) + fl(delta'[t].im * delta'[t].im)))
   step = fl(fl(fl(mu * mu) * n2) * recip(fp32(Ex)))
   c_new[t] = (fl(c[t].re + fl(mu * delta[t].re)), fl(c[t].im + fl(mu * delta[t].im)))

The solve ends with ``OUTCOME_DIVERGING`` unless ``step <= ENG_STEP_LIMIT``.
In a probe slot of `Delay probe`_, which the solver knows from ``PROBE`` of
the slot's ``ENG_BR_LAG`` copy in ``slot_cfg``, taken at ``start``, it also
ends so unless ``step <= fl(S_b * 2^-2)``. ``S_b`` is the step of the last
solve of branch ``b`` that formed one. The solver keeps ``S_b`` for every
branch and stores it at the step check of every ``OP_SOLVE``, after the
comparison. Reset sets it to zero, and soft reset and the other operations
keep it. A probe slot always follows the refused slot of its branch with no
solve of the branch between, so ``S_b`` is the step of the refused slot.
The scaling by ``2^-2`` changes only the exponent as `Floating-point
rules`_ describe, so it gives zero below ``2^-126`` and leaves an infinite
or NaN ``S_b`` as it is. A NaN step or limit, and in a probe slot a NaN
``S_b``, therefore refuses the step, and the solve also ends with ``OUTCOME_DIVERGING`` if any ``delta`` or
``c_new`` value is infinite or NaN. The solver checks all of
them after the update and then skips the gain hold, so the outcome does not
depend on which check failed first. ``c`` is read from the current half
when the update starts.

``step`` is the energy that the damped step adds to the output through the
diagonal of ``R``, relative to the energy of the reference. Because
``2^(2 k_t) <= R[t][t] < 2^(2 k_t + 2)``, it lies between a quarter of and
once ``mu^2 * sum R[t][t] |delta[t]|^2 / Ex``, apart from FP32 rounding.
Only the bit-true ``step`` is a reference for the outcome. A test that
needs ``delta[t]`` forms it from word ``900 + t`` and ``k_t``. The cross
terms of ``R`` are left out on purpose. A step that a misaligned or
compressed capture produces is made of large terms that cancel in the
output, and the limit must refuse it although its exact output energy is
small.

``ENG_STEP_LIMIT`` must be positive and finite. A negative or NaN limit
refuses every step, and an infinite one refuses only a NaN step, in a
probe slot as in any other.
*Job sequencing and adaptation rules*, section Step limit and drive
level, gives the figures behind the reset value.

Linear gain hold
~~~~~~~~~~~~~~~~

The linear gain of the predistorter over the capture is ``Gamma = sum u(n)
conj(x(n)) / Ex`` with ``u = sum c_t phi_t``, which is ``H / Ex`` with
``H = sum c_t h[t]``. The solver scales ``c_new`` by ``beta = T / Gamma``,
with ``T`` the programmed constant (``ENG_GAIN_RE``, ``ENG_GAIN_IM``),
without a divide:

.. code-block:: text

   H = 0
   for t = 0 .. B - 1:
       H = H + c_new[t] * h[t]
   m = fl(fl(H.re * H.re) + fl(H.im * H.im))
   f = fl(fp32(Ex) * recip(m))
   v = (fl(H.re * f), -fl(H.im * f))
   beta = T * v
   c_out[t] = beta * c_new[t]

``h`` and ``H`` are used unscaled, as stored. A zero ``m`` or a non-finite
``beta`` ends the solve with ``OUTCOME_DIVERGING``, and so does an infinite
or NaN ``m``, which ``recip`` cannot take. ``c_out`` is written to
workspace addresses ``940 + t`` for the LUT builder.

Reciprocal and reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are pipelined units built from the FP32 multiplier and adder, with a
seed table and two Newton-Raphson steps, so a model reproduces them bit for
bit with the same FP32 operations. Their inputs are positive and normal,
because the callers check them first.

For ``recip(a)``, write ``a = m * 2^e`` with ``m`` in [1, 2) and let ``i`` be
the top 7 fraction bits of ``m``. The seed and steps are

.. code-block:: text

   r = round(4096 / (1 + (i + 0.5) / 128)) / 4096
   repeat 2 times:
       t = fl(m * r)
       t = fl(2 - t)
       r = fl(r * t)
   recip(a) = r * 2^-e

The final scaling flushes a result below ``2^-126`` to zero, which happens
only for ``a`` of ``2^126`` or more.

For ``rsqrt(d)``, write ``d = m * 2^(2e)`` with ``m`` in [1, 4). Let ``i`` be
the top 6 fraction bits of ``m`` and ``v = 1`` if ``m >= 2``, else 0 (the
fraction bits are those of the FP32 significand, so for ``m >= 2`` they
describe ``m / 2``):

.. code-block:: text

   c = (1 + v) * (1 + (i + 0.5) / 64)
   y = round(4096 / sqrt(c)) / 4096
   h = m / 2
   repeat 2 times:
       t = fl(y * y)
       t = fl(t * h)
       t = fl(1.5 - t)
       y = fl(y * t)
   rsqrt(d) = y * 2^-e

``round`` in the seeds is to nearest, ties away from zero, and each table
has 128 entries of 13 significant bits. The seed error is below 0.4%, so
two steps reach the FP32 rounding floor. Both results must lie within 2 ulp
of the exact value, and the accuracy bound below relies on that.

Coefficient store
~~~~~~~~~~~~~~~~~

The coefficients ``c`` of every branch are kept in FP32, current and
previous, 40 complex words each. They sit in two single-port RAMs of 320 x
32 bits (real and imaginary parts) behind ``sdf_ram_sp``, so a host write
of one part needs no read-modify-write. Physical word ``80 b + 40 h + t``
holds term ``t`` of half ``h`` of branch ``b``, and a per-branch bit
``CUR`` names the current half. Each branch also has the flags
``C_VALID``, ``PREV_VALID`` and ``COMPARE_PENDING`` and the value
``eps_ref``, all reset to zero, with ``CUR`` reset to 0. Each half of every
branch also keeps a fit node (6 bits, reset to 63) and a held node for
each of the 12 LUTs (7 bits each, reset to 64), in flip-flops. ``F_b`` on
``fit_node`` and ``H_b[j]`` on ``held_node`` are those of the current
half, so a rollback returns to the nodes of the previous coefficients
with them. The nodes of a half can be read and written over APB in the
node words of the coefficient window (see `Host accesses`_).

.. list-table:: Operations on the coefficient store
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Effect
   * - ``OP_SOLVE``
     - reads the current half, writes nothing in the store
   * - ``OP_LOAD`` (software build)
     - copies the current half into workspace ``940 .. 979`` for the
       builder, with no update and no gain hold
   * - ``OP_COMMIT`` after a slot
     - copies workspace ``940 .. 979`` into the other half, stores
       ``commit_fit`` (the slot's ``F``, see `LUT builder`_) and
       ``commit_held`` (the build's ``H[j]``) as its nodes, flips ``CUR``, sets
       ``PREV_VALID`` to the old ``C_VALID``, sets ``C_VALID`` and
       ``COMPARE_PENDING`` and stores ``eps_ref``
   * - ``OP_COMMIT`` after a software build
     - keeps ``CUR``, the coefficients and their fit node, ``C_VALID`` and
       ``eps_ref``, stores ``commit_held`` as the held nodes of the current
       half, ignores ``commit_fit``, and clears ``PREV_VALID`` and
       ``COMPARE_PENDING``
   * - ``OP_ROLLBACK`` (engine or ``BR_CMD.ROLLBACK``)
     - flips ``CUR`` and clears ``PREV_VALID`` and ``COMPARE_PENDING`` if
       ``PREV_VALID`` is set, and clears ``C_VALID`` otherwise
   * - host write of the current half
     - writes the part, sets the fit node of the current half to 63 and
       its held nodes to 64, sets ``C_VALID``, clears ``PREV_VALID`` and
       ``COMPARE_PENDING``
   * - host write of a node word of the current half
     - sets the nodes of that word in the current half and changes nothing
       else, also while ``C_VALID`` is low
   * - software swap of a LUT bank (``BR_CMD.SWAP``)
     - clears ``C_VALID``, ``PREV_VALID`` and ``COMPARE_PENDING``

The sequencer issues ``OP_COMMIT`` in the clock in which it requests the
slot-end swap or the swap of a software build. The store changes about 22
clocks before the bank flips, and the sequencer's readback and the
register file hide the difference from software (see *Job sequencing and
adaptation rules*, section Readback and events). Terms from ``B`` to 39 of a committed half are written
with zero. The build's swap puts the table it replaces into the bank's
rollback copy, so the store must forget its previous half and the pending
comparison at the same time, as it does for a software swap.

The solver treats ``OP_COMMIT`` as a commit after a slot only when the last
``OP_SOLVE`` or ``OP_LOAD`` it ran was an ``OP_SOLVE`` of the same branch
that ended with ``OUTCOME_OK``, and no ``OP_ROLLBACK`` or ``cancel`` came
between them. It treats it as a commit after a software build when the last
of them was an ``OP_LOAD`` of the same branch that completed, with no other
start or ``cancel`` between. Any other commit changes nothing. Every commit
ends with ``OUTCOME_OK``. A commit after a build reaches the store as a
commit into the current half, which is how the store tells it apart. The half that a commit writes is chosen at its start.
``CUR``, the flags, ``eps_ref`` and the nodes of the written half take
their new values in the clock after ``done`` of ``OP_COMMIT`` or
``OP_ROLLBACK``, and ``OP_COMMIT`` samples ``commit_fit`` and
``commit_held`` in the clock of its ``done``. A solve that passes check 2
clears ``COMPARE_PENDING`` before its ``done``.

The store takes these inputs for each branch:

.. list-table:: Store inputs
   :header-rows: 1
   :widths: 20 80

   * - Input
     - Meaning
   * - ``engine_own``
     - High while the engine owns the branch or its ``BUILD_BUSY`` is high.
       The sequencer forms it, and a host write to the current half is
       refused while it is high.
   * - ``swap``
     - The single-clock ``BR_CMD.SWAP`` strobe. Neither the slot-end swap
       nor the swap of a software build is sent here.
   * - ``rollback``
     - The single-clock ``BR_CMD.ROLLBACK`` strobe.

When several events meet on one branch in one clock, they apply in this
order: the operation's own update, a host write, ``rollback`` and then
``swap``.

Host accesses
~~~~~~~~~~~~~

``host_req.addr`` is the word offset from the start of the coefficient
windows (``0x0C000``), so bits 9:0 are ``{b[1:0], half, t[5:0], part}`` and
the bits above them must be zero. Terms 62 and 63 of each half are the
node words, which the solver serves from the node flip-flops and never
from the RAMs:

.. list-table:: Node words
   :header-rows: 1
   :widths: 20 80

   * - Word ``{t, part}``
     - Contents
   * - ``{62, 0}``
     - ``F_b`` in bits 5:0
   * - ``{62, 1}``
     - ``H_b[0]`` to ``H_b[3]``
   * - ``{63, 0}``
     - ``H_b[4]`` to ``H_b[7]``
   * - ``{63, 1}``
     - ``H_b[8]`` to ``H_b[11]``

Held node ``H_b[4 w + k]`` of word ``w`` lies in bits ``8 k + 6 .. 8 k``.
Other bits read as zero and are ignored when written, and a written held
node above 64 is stored as 64. ``CFG.max_basis`` must be at most 40, the
size of a half, so no coefficient term reaches the node words. The solver
answers with ``error`` set, and changes nothing, for a branch that the
build does not have, for any other term at or above ``CFG.max_basis``,
for set upper bits, for a write to the previous half and for a write while
``engine_own`` of the branch is high.
It accepts a request only while no operation uses the store, and it answers
with ``ready`` in the clock after it accepts. An access therefore completes
in its second clock when the store is free. ``OP_LOAD`` and ``OP_COMMIT``
hold the store for 43 clocks and ``OP_SOLVE`` for ``B + 2`` clocks at the
start of the update.

Timing
~~~~~~

At 24 terms the checks take about 60 clocks, the Cholesky decomposition
about 4,800, the two substitutions about 800 and the update, step limit and
gain hold about 250, so ``OP_SOLVE`` takes at most 6,000 clocks. At 40
terms it takes at most 18,000. ``OP_LOAD`` and ``OP_COMMIT`` take at most
100 clocks.

The clock count of a solve depends only on ``B`` and on where it ends, not
on the data. The substitutions and the update take longer than the
estimates above, because each step of their chains waits for the full
pipeline, and the Cholesky decomposition takes less. The smoke test
(``make test TEST_ARGS="-k solver_smoke"``) measures these counts from
``start`` to ``done``, the 40-term case in a build with ``CFG.max_basis``
of 40:

.. list-table:: Measured clock counts
   :header-rows: 1
   :widths: 60 40

   * - Operation
     - Clocks
   * - ``OP_SOLVE`` at 8 terms
     - 1,113
   * - ``OP_SOLVE`` at 24 terms
     - 5,375
   * - of which checks, Cholesky, substitutions, update and gain hold
     - 41, 3,951, 996, 387
   * - ``OP_SOLVE`` at 40 terms
     - 16,695
   * - of which checks, Cholesky, substitutions, update and gain hold
     - 57, 13,991, 2,084, 563
   * - Refusal by check 1
     - 2
   * - Refusal by check 3 at 8 terms
     - 32
   * - ``OP_LOAD``, ``OP_COMMIT``
     - 43
   * - ``OP_ROLLBACK``, ``OP_COMMIT`` after a build or that changes
       nothing
     - 1

LUT builder
-----------

The builder evaluates, for each DPD branch term ``j`` and node ``i``,

.. code-block:: text

   alpha = min(i, L) / 64                          i = 0 .. 63
   P[0] = 1
   P[k] = fl(P[k-1] * alpha)                       k = 1 .. 7
   acc = 0
   for t = 0 .. B - 1 with term j_t = j:
       acc = (fl(acc.re + fl(c[t].re * P[k_t])), fl(acc.im + fl(c[t].im * P[k_t])))

with ``c`` read from workspace ``940 .. 979``. Only terms below both ``B``
and ``CFG.max_basis`` take part, and a basis entry with ``j`` above 11
feeds no LUT. A term with no basis entry gives a LUT of zeros.

Each part of ``acc`` is multiplied by ``2^16`` (an exponent change, exact
in a float64 model) and rounded to the nearest integer, ties to even. If
both rounded parts lie in the range -131,072 to 131,071, they are the
entry. Note that ``-2 - 2^-17`` rounds to -131,072 and fits, while ``2 -
2^-17`` rounds to 131,072 and does not. An entry with a part outside the
range is clamped, which scales both parts by one factor and so keeps the
phase:

.. code-block:: text

   m     = max(|acc.re|, |acc.im|)
   f     = fl(C * recip(m))                      C = 131071 / 65536
   e.re  = clamp(round_even(fl(acc.re * f) * 2^16), -131071, 131071)
   e.im  = clamp(round_even(fl(acc.im * f) * 2^16), -131071, 131071)

with ``recip`` as in `Reciprocal and reciprocal square root`_. ``C`` is
exact in FP32, and ``m`` is then at least ``2 - 2^-17``, so ``recip``
always gets a positive normal input. A part that is NaN or whose magnitude
is ``2^126`` or more, infinity included, makes the entry invalid instead,
and an invalid entry is written as zero in both parts.

Three kinds of node bound the table. The fit node ``F`` is the highest
node that the solve saw. Nodes above the node limit ``L`` hold the entry of
node ``L``, because ``alpha`` stops at ``L / 64``, so every entry above
``L`` is a copy of the entry at ``L``, clamping included. The held nodes
``H_b[j]`` are the values stored with the current coefficients of the
branch, one for each LUT ``j``. ``sdf_engine`` sets ``F`` and ``H_b`` at
the builder's ``start``, and the builder derives ``L`` from ``F``:

.. code-block:: text

   F = min(K + 1, 63)    build after OP_SOLVE (adaptation slot)
   F = F_b               build after any other operation (software build)
   L = min(F + M, 63)    M = 12

with ``K`` the peak node of the slot's accumulation (``peak_node``), ``M``
the node margin (``sdf_pkg::LUT_NODE_MARGIN``) and ``F_b`` the fit node
stored with the current coefficients (see `Coefficient store`_). ``K + 1``
is the upper node of the interpolation at index ``K``, so the actuator
reads no node above ``F`` for any sample of the slot's stream.

Each entry counts toward ``clamped`` and the outcome as follows, and the
build ends with ``OUTCOME_DIVERGING`` if any entry calls for it:

.. list-table:: Entries and the build outcome
   :header-rows: 1
   :widths: 40 30 30

   * - Entry at node ``i`` of LUT ``j``
     - Counted in ``clamped``
     - Outcome of the build
   * - fits
     - no
     - ``OUTCOME_OK``
   * - clamped, ``i > F`` or ``i >= H_b[j]``
     - yes
     - ``OUTCOME_OK``
   * - clamped, ``i <= F`` and ``i < H_b[j]``
     - yes
     - ``OUTCOME_DIVERGING``
   * - invalid, any node
     - no
     - ``OUTCOME_DIVERGING``

The build reports its own held nodes on ``held_node``. ``H[j]`` is the
lowest node from which every entry of LUT ``j`` up to node 63 is clamped,
and ``L + 1`` when the entry at node 63 is not clamped. From ``H[j]`` up
the table therefore applies no entry of the polynomial, because every entry
there is clamped or, above ``L``, held. A build that clamps at node 45 of
LUT 5 and nowhere else, with ``L`` of 53, gives ``H[5] = L + 1 = 54`` and
leaves node 45 to be refused once a fit covers it. The store keeps ``H[j]``
with the coefficients at ``OP_COMMIT``, and they become ``H_b[j]`` of the
next build on the branch. ``held_node`` reads 64 for every LUT after reset.

``clamped`` counts a clamped entry when the builder presents its I write,
the copies above ``L`` included, so it is at most 768. An entry whose
write the bank refuses is therefore counted. From the clock after
``start``, ``clamped`` reads zero and every ``H[j]`` reads 64, and ``H[j]``
takes its final value in the clock in which the I write of node 63 of LUT
``j`` is presented. A ``cancel`` leaves both at partial values.

Above ``F`` the polynomial is an extrapolation. A strongly compressing PA
asks for a gain that grows fast near the top of the signal, so once the
loop has converged the polynomial can pass the entry range a few nodes
above ``F``, which a signal with larger peaks than the capture will reach.
The clamp gives those nodes the largest gain the entry allows, in the
phase that the polynomial gives, and adaptation goes on.

Within the range that the solve saw, a clamp is divergence only where the
table in service followed its polynomial. The update corrects the response
that the actuator applied, which in LUT ``j`` is the polynomial below
``H_b[j]`` and a clamped or held entry from ``H_b[j]`` up. Below ``H_b[j]``
a clamp therefore means that the fit itself asks for more gain than the
table holds, and the slot is refused. From ``H_b[j]`` up the coefficients
carry an excess that the actuator never applied and the update cannot
see, so a clamp there is counted and the slot goes on. This is what
happens when a louder signal (a carrier enabled on the branch) raises
``F`` over ``H_b[j]``. The new table applies the clamped entries, whose
error the following slots see, and those slots pull the coefficients back
into range node by node.

``H_b[j]`` is trusted as stored. After a host write of the coefficients it
is 64, also while the table built from the old coefficients is still in
service, so any clamped entry at or below ``F`` refuses the next build. A
node word that you write is used as written, and a held node of 0 turns
the check off for its LUT. A software build of coefficients that a slot
committed uses the slot's ``F`` and ``H[j]``, so it writes the slot's
table bit for bit as long as ``ENG_BASIS`` and ``ENG_BASIS_COUNT`` are
unchanged since the slot. It can still refuse a clamp at or below ``F``
that the slot accepted, where the LUT comes back into range above that
clamp, because the slot's own ``H[j]`` then lies above it.
To rebuild coefficients that you read from the window, write the node
words back after the coefficients.

``K`` is taken over every stream sample, while the sums start at the
fourth (see `Summed samples`_). With lags of zero the three leading
samples enter no sum, so ``F`` can lie above the nodes that the fit saw
by their amplitude.

The margin ``M`` keeps the polynomial for 12 nodes above ``F`` because
the signal outside the capture has larger peaks than the capture, and a
gain held flat just above ``F`` costs ACLR on those peaks. For a
noise-like signal the largest amplitude of a slot of 147,456 clocks lies
about 29% above the largest amplitude of a 2,048-sample capture, which is
9 nodes at ``F = 31`` and 12 nodes at ``F = 42``. Above ``L`` the gain is
held, so a louder signal than any capture so far (a carrier enabled on the
branch) meets the gain of node ``L`` and not an extrapolation dozens of
nodes long. Its own captures then have a higher ``K``, and the following
slots fit it. At ``K`` of 50 or more ``L`` is 63, and only the clamp acts.

The entries are written in the order ``j = 0 .. 11``, ``i = 0 .. 63``, I
before Q, through the engine port of the branch's coefficient bank
(``sdf_pkg::mem_req_t`` and ``mem_rsp_t``) at word address ``{1'b0, j[3:0],
i[5:0], part}``, following the handshake of *DPD and PA protection*,
section Coefficient bank. The builder presents the next write in the clock
after ``ready``, and it never withdraws a request before its ``ready``.
After the last write the builder reports the outcome of the table above,
so a diverging table is written but never swapped in. ``done`` is high in
the clock after the ``ready`` of the last write.

A response with ``error`` set stops the build, and ``done`` follows in the
next clock with ``OUTCOME_DIVERGING``. No further write is presented. On
``cancel`` no new write is presented and no ``done`` is sent. A write that
is already presented is held until its ``ready``, and the builder is idle
in the clock after it. Without such a write the builder is idle in the
clock after ``cancel``.

Pipeline
~~~~~~~~

One complex multiply and add lane evaluates the sums with the FP32 units
of the solver. Four consecutive nodes form a group, and the lane issues
term ``t`` for the four nodes of a group on four consecutive clocks, so the
adder result of each node returns exactly when its next term issues. A
group therefore takes four clocks per basis term of its LUT, and one step
with a zero coefficient when the LUT has none. The powers ``P[k]`` are a
constant table that the RTL derives from the recurrence above when it is
elaborated. Every sum then goes both to the rounding and to the clamp,
which forms ``m``, ``recip(m)`` and the three products in FP32 units of
its own, and the entry takes the clamped parts when a rounded part falls
outside the range. The finished entries wait in a queue, and a group issues
only when the queue has room for it, so the longer pipeline costs no
throughput.

Timing
~~~~~~

A write takes two clocks when the bank does not hold it, ``ready`` in the
second clock of ``valid`` and the next request in the clock after, so the
1,536 writes take 3,072 clocks. The lane keeps up with the writes while no
LUT has more than four basis terms. A build must take at most 4,800 clocks
at default sizes when the bank never holds a write. The smoke test
(``make test TEST_ARGS="-k lut_builder"``) measured these times from
``start`` to ``done``:

.. list-table:: Measured build times
   :header-rows: 1
   :widths: 60 40

   * - Basis table of 24 terms
     - Clocks
   * - Reset table
     - 3,125
   * - Eight powers on each of LUTs 0 to 2
     - 3,897
   * - All terms on LUT 0 (software build only)
     - 4,409

Workspace
---------

The workspace holds 1,024 complex FP32 words in two banks of 512, each a
single-port SRAM behind ``sdf_ram_sp``. Bit 0 of the address picks the
bank (even or odd) and the bits above it the word in the bank. Every
request has a read latency of one clock (``sdf_pkg::ws_req_t`` and
``ws_rsp_t``). The workspace is placed in ``sdf_solver``, which gives the
accumulator its write port during accumulation and the builder its read
port during the build. The solver and the builder issue at most one
request per clock. The accumulator issues up to two (``ws_req[0]`` and
``ws_req[1]``), which must address different banks, and it only writes.
Two accumulator requests in one bank, a read on ``accum_ws_req[1]`` and a
workspace request from a unit that is not running are assertion
failures.

.. list-table:: Workspace layout
   :header-rows: 1
   :widths: 25 75

   * - Addresses
     - Contents
   * - ``0 .. 819``
     - ``R``, upper triangle row by row at ``q`` (``G`` words), then
       overwritten by ``U`` with ``w_j`` in place of ``U[j][j]``
   * - ``820 .. 859``
     - ``r[i]``
   * - ``860 .. 899``
     - forward substitution ``z[i]``
   * - ``900 .. 939``
     - scaled step ``delta'[i]``
   * - ``940 .. 979``
     - ``c_out[t]`` for the builder and the commit
   * - ``980 .. 1019``
     - ``h[t]``
   * - ``1020 .. 1023``
     - scratch of the solver

Row ``i`` of ``R`` starts at ``i B - i (i - 1) / 2``, so the layout depends
on ``B``. Nothing in the workspace is reset, and every word is written
before it is read in a slot.

Engine wrapper
--------------

``sdf_engine`` holds one instance each of the observation scheduler, the
capture unit, ``sdf_align``, ``sdf_basis_accum``, ``sdf_solver`` and
``sdf_lut_builder``, and connects them as the sections above describe. The
top level places it beside the register file, which holds the job
sequencer.

.. list-table:: Ports of ``sdf_engine``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Type and use
   * - ``cmd``, ``evt``
     - in, out
     - ``eng_cmd_t`` from the sequencer, ``eng_evt_t`` to it, which also
       carries the builder's ``clamped``
   * - ``eng_cfg``, ``sched_cfg``, ``cap_cfg``
     - in
     - settings of the engine units, the scheduler (weights and bound) and
       the capture unit
   * - ``term_cfg``
     - in
     - DPD lags of every branch, the accumulator taking those of
       ``cmd.accum.branch`` at its start
   * - ``reference``, ``gain_unity``
     - in
     - DPD input and unity-gain status of every branch, for the capture
   * - ``obs_data``, ``obs_valid``
     - in
     - observation samples, two ``{Q, I}`` words per clock
   * - ``engine_own``, ``bank_swap``, ``bank_rollback``
     - in
     - per branch, for the coefficient store
   * - ``coef_state``, ``normalized_error``, ``align_result``,
       ``accum_result``
     - out
     - readback, which the sequencer collects per branch
   * - ``coef_host_req``, ``coef_host_rsp``
     - in, out
     - coefficient window
   * - ``cap_host_req``, ``cap_host_rsp``
     - in, out
     - capture window
   * - ``bank_req``, ``bank_rsp``
     - out, in
     - engine port of every branch's coefficient bank

The LUT builder's writes go to the bank of the branch named in its last
``start``, and the other banks see no request. The top level drives
``bank_swap`` and ``bank_rollback`` from the software strobes
``BR_CMD.SWAP`` and ``BR_CMD.ROLLBACK`` alone, as `Coefficient store`_
requires. The sequencer's own swaps and rollbacks reach the banks through
``sdf_branch``, ORed with the software strobes, and reach the store as
solver operations.

Slot time at default sizes
--------------------------

The table gives the upper bound of each step at 24 terms and 8,192-sample
captures with the default lag range, against a slot of 147,456 clocks
(400 us). They are bounds that the units must meet, not measurements. Lags
0 to 63 give the largest ``Nu``, so the table takes them.

.. list-table:: Clocks per step
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Clocks
   * - Settle (5 us programmed)
     - 1,843
   * - Capture, 8,192 samples at two per clock
     - 4,096
   * - Alignment, four envelope passes, one integer and one fractional pass
     - 12,808
   * - Accumulation, 11 passes of 8,121 samples
     - 89,771
   * - Solve, update and gain hold
     - 6,000
   * - LUT build and shadow write
     - 4,800
   * - Total
     - 119,318 (324 us)

At 40 terms accumulation takes 29 passes (236,669 clocks) and the solve up
to 18,000 clocks, so you must program a slot of at least 280,000 clocks
(about 760 us).

Accuracy
--------

The test compares every accepted solve with ``numpy.linalg.lstsq`` on the
same data. The reference builds ``Phi`` and ``e`` bit-true from the
captured samples as above and solves in float64:

.. code-block:: text

   lambda = 0:   delta_ref = lstsq(Phi, e)
   lambda > 0:   delta_ref = S * lstsq([Phi S; sqrt(lambda) I], [e; 0])

where ``S`` holds the power-of-two scales ``s_i``. The relative error
``||delta - delta_ref|| / ||delta_ref||`` (2-norms) must not exceed

.. code-block:: text

   bound = 4 sqrt(B) u kappa + 2^-20        u = 2^-24

with ``kappa`` the 2-norm condition number of ``A``, computed in float64.
Because ``A`` and ``delta'`` are related by ``A delta' = b``, a
normwise backward error ``||dA|| <= eta ||A||`` gives a relative error of at
most ``eta kappa`` to first order. Rounding ``A`` into FP32 perturbs every
entry by at most ``u`` of itself, so ``eta`` is at most ``sqrt(B) u`` for
the conversion. With the diagonal scaled to the range 1 to 4 the Cholesky
factor has no growth, and its rounding errors are of the same order, which
the factor 4 covers together with the 2-ulp error of ``rsqrt``. The
constant term covers the rounding of ``delta`` itself. The worst-case
bound of Higham (*Accuracy and Stability of Numerical Algorithms*, 2nd ed.,
Theorem 10.4) grows with ``B^2`` and is not used, because it is far from
what FP32 Cholesky solves reach. The test reports the measured ratio of
error to bound for every case. At 24 terms the bound is 0.012 for
``kappa = 10^4`` and reaches 0.1 near ``kappa = 8 * 10^4``. Above that the
solve is still accepted if its pivots pass, but its accuracy is poor, so
you should raise ``ENG_LAMBDA`` for such a basis. The normal equations
square the condition of ``Phi``, which is why the scaling comes first.

The alignment must recover the delay and gain of a linear test channel,
with any gain and phase, within the limits below when all of these
conditions hold:

- The true delay ``Dt`` lies at least 2 samples inside the lag range
  (``D_first + 2 <= Dt <= D_last - 2``).
- The window has ``Na = 2,048`` samples.
- The observation has an SNR of at least 30 dB.
- The larger of ``|C(D*).re|`` and ``|C(D*).im|`` is at least 2^31. With
  ``x`` at -12 dBFS RMS, this needs a channel gain of at least 0.022.
- The nominal carrier plan of ``x`` has an RMS bandwidth of at least
  28 MHz about its centroid.
- Every carrier of the nominal plan is at least 20 MHz wide.
- The normalized autocorrelation magnitude ``|r(t)|`` of the nominal plan,
  computed from its power spectrum, has no local maximum above 0.9 times
  ``|r(1/2)|`` at lags ``1 <= |t| <= 4.5``. A local maximum is a lag
  where ``|r|`` is at least its value at the lags just before and after
  it, so a value at either end of the interval that is still rising
  toward a peak outside it does not count.

A single 100 MHz carrier anywhere in the band meets the last three
conditions, and so do the spread and wide composites of the sweep under
`Fractional delay`_. Fringes farther than 4.5 samples from the peak are
left to the envelope search and do not void the tolerances.

.. list-table:: Alignment tolerances
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Tolerance
   * - Integer delay ``D*``
     - the nearest integer to the true delay, or the next one when the
       fraction is within 1/8 of one half
   * - Delay in eighths
     - within 1/8 sample of the true delay, or within 1/4 sample when
       ``D*`` is the lower integer of a delay whose fraction is above one
       half
   * - Gain magnitude ``|G|``
     - within 2% of the channel gain, or from ``0.98 |r(1/4)|`` to 1.02
       times the channel gain when ``D*`` is the lower integer of a delay
       whose fraction is above one half
   * - Gain phase
     - within 0.02 rad of the channel phase plus ``2 pi fc (Df - Dt)``,
       with ``fc`` the power centroid of ``x`` in cycles per sample, ``Df``
       the delay found and ``Dt`` the true delay
   * - ``gi``, ``gq`` against ``1 / G`` from float64 on the same ``C_p*``
       and ``Ex``
     - within ``2^-15`` of the larger part, relative

A plan that meets every condition but the RMS bandwidth, such as one
20 MHz carrier alone, must be aligned with the delay in eighths within
1 1/4 samples of the true delay and the gain within the magnitude and
phase limits above, or be refused with ``OUTCOME_ALIGN_WEAK``, which
for an ambiguous delay has ``ambiguous`` set. A slot that is accepted
on such a plan can set a held delay up to 1 1/4 samples off. Because a
result with a held delay lies within half a sample of it or is refused,
the later slots of that plan are then found within 1 3/4 samples of the
true delay or refused, and you should clear ``VALID`` before the branch
carries a wider plan. The
fractional search then cannot resolve an eighth, and the integer delay can
be the second integer from the true delay.

A plan that meets every condition but the side-peak condition, and whose
local maxima above the limit all lie at ``1 <= |t| <= 4.5``, must be
aligned within the tolerances above or be refused with
``OUTCOME_ALIGN_WEAK`` and ``ambiguous`` set. Pairs of 20 MHz carriers at
-100 and +100, -138.24 and +138.24 or -200 and +200 MHz, 50 MHz carriers at
-100 and +100 MHz and 100 MHz carriers at -150 and +150 MHz are such
plans. The side-peak check refuses a large share of their delays (see the
sweep under `Fractional delay`_), and two 20 MHz carriers at -200 and +200
MHz are refused at every delay, so such a plan is adapted seldom or never
without a held delay.

With a valid held delay within 1/4 sample of the true delay, the side-peak
condition does not apply. A plan that meets the other conditions must
then be aligned within the tolerances above or be refused with
``OUTCOME_ALIGN_WEAK`` and ``ambiguous`` set, and a plan that also fails
the RMS bandwidth must meet the wider delay limit above or be refused.
Nothing checks a held delay that you write against the capture. A held
delay one fringe off gives a result one fringe off, with ``De`` in
``envelope_lag`` as the only sign of it.

If another condition does not hold, the tolerances do not apply. A single
carrier narrower than 100 MHz can be found
3/16 sample or more from the true delay. With ``Na = 1,024`` the sweep found
2 of 384 delays of a 100 MHz carrier at 170 MHz 5/32 sample off, and with
the larger part of ``C(D*)`` near 2^29 it found up to 8 of 384 delays 3/16
sample off, so you should expect errors of up to 3/16 sample below these
limits.
