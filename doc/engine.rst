Adaptation engine
=================

The adaptation engine updates the DPD coefficients of one branch per slot.
The job sequencer selects the branch, settles the observation switch and
fills a capture buffer with the branch's DPD input ``x`` (the reference) and
the feedback samples ``y`` (the observation). Four units then run in turn on
that buffer:

#. ``sdf_align`` finds the delay and the complex gain of ``y`` against
   ``x``.
#. ``sdf_basis_accum`` forms the basis ``Phi`` of the generalized memory
   polynomial from ``x`` and accumulates the normal equations in fixed
   point, on the aligned error ``e`` that ``sdf_align`` streams.
#. ``sdf_solver`` scales and converts the sums to FP32, solves the
   regularized normal equations by Cholesky decomposition, applies the
   damped update to the branch's coefficients ``c`` and holds the linear
   gain.
#. ``sdf_lut_builder`` expands ``c`` into the twelve LUTs and writes them
   into the shadow bank through the coefficient bank's engine port.

The bank swaps at the end of the slot only if every unit reported
``OUTCOME_OK``. The engine is one shared instance, and every unit serves the
branch named in its start command. The rules that tie the engine to the
bank and the register file are in *Job sequencing and adaptation rules*,
section Adaptation engine rules.

Conventions
-----------

A sample is a 16-bit two's complement I and Q pair. Fixed-point quantities
are exact integers, ``>>`` is an arithmetic shift (floor), and ``conj(a) *
b`` of integer complex values has ``re = a.i * b.i + a.q * b.q`` and
``im = a.i * b.q - a.q * b.i``.

Floating-point values are IEEE 754 single precision (FP32). Every operation
rounds to nearest even, and no operation is fused. ``fl(a op b)`` is one
operation, and operations run exactly in the order written. Converting an
integer to FP32 rounds once. A complex FP32 word (``cfp32_t``) holds the
real part in bits 31:0. Complex products are formed as

.. code-block:: text

   a * b         re = fl(fl(a.re * b.re) - fl(a.im * b.im))
                 im = fl(fl(a.re * b.im) + fl(a.im * b.re))
   conj(a) * b   re = fl(fl(a.re * b.re) + fl(a.im * b.im))
                 im = fl(fl(a.re * b.im) - fl(a.im * b.re))

A bit-true model must also share these rules:

* A result is rounded as IEEE 754 rounds it with subnormals, and a result
  below ``2^-126`` in magnitude is then replaced by zero of its sign. A
  subnormal operand acts as zero of its sign.
* An exact cancellation gives ``+0``, ``-0 + -0`` gives ``-0``, and every
  NaN result is ``0x7FC00000``.
* Comparisons follow IEEE 754 after operands are flushed, so any
  comparison with a NaN is false.
* Scaling by a power of two changes only the exponent and flushes a result
  below ``2^-126`` to zero.

``N`` is the capture length in samples, ``B`` the basis count
(``ENG_BASIS_COUNT``), and ``D_first`` and ``D_last`` the first and last lag
of the lag range. Capture sample ``n`` counts from 0.

Ports
-----

Every unit has ``clk``, ``rst_n`` and the parameter ``CFG``, and takes its
structs as type parameters with the ``sdf_pkg`` types as defaults.

.. list-table:: Ports of the four units
   :header-rows: 1
   :widths: 18 22 8 52

   * - Unit
     - Port
     - Dir
     - Type and use
   * - all
     - ``start``, ``done``
     - in, out
     - ``eng_start_t``, ``eng_done_t``, see `Sequencing and outcomes`_
   * - all
     - ``settings``
     - in
     - ``eng_cfg_t`` from the sequencer's ``slot_cfg``
   * - ``sdf_align``
     - ``cap_req``, ``cap_rsp``
     - out, in
     - Capture read port (*Capture*, section Read ports)
   * - ``sdf_align``
     - ``pass_request``, ``stream``
     - in, out
     - One-clock request for an aligned pass, and ``aligned_t`` with
       ``x`` and ``e`` of one usable sample per clock
   * - ``sdf_align``
     - ``result``
     - out
     - ``align_result_t``, held from ``done`` to the next ``start``
   * - ``sdf_basis_accum``
     - ``term_cfg``
     - in
     - Lags of the 12 DPD terms of the branch
   * - ``sdf_basis_accum``
     - ``pass_request``, ``stream``
     - out, in
     - Pass requests to ``sdf_align`` and its stream
   * - ``sdf_basis_accum``
     - ``ws_req``, ``ws_rsp``
     - out, in
     - ``ws_req_t [1:0]`` (``WS_BANKS`` of 2), two workspace writes per
       clock
   * - ``sdf_basis_accum``
     - ``result``
     - out
     - ``accum_result_t``, held from ``done`` to the next ``start``
   * - ``sdf_solver``
     - ``accum_result``
     - in
     - Energies, diagonal positions and peak node of the slot
   * - ``sdf_solver``
     - ``accum_ws_req``, ``accum_ws_rsp``, ``build_ws_req``,
       ``build_ws_rsp``
     - in, out
     - Workspace ports of the accumulator and the LUT builder
   * - ``sdf_solver``
     - ``host_req``, ``host_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``, coefficient window
   * - ``sdf_solver``
     - ``engine_own``, ``swap``, ``rollback``
     - in
     - Per branch, for the store, see `Coefficient store`_
   * - ``sdf_solver``
     - ``coef_state``, ``normalized_error``
     - out
     - Store state per branch, and ``eps`` of the last ``OP_SOLVE``
   * - ``sdf_solver``
     - ``commit_fit``, ``commit_held``, ``fit_node``, ``held_node``
     - in, out
     - Nodes stored by ``OP_COMMIT``, and the stored ``F_b`` and
       ``H_b[j]`` of every branch
   * - ``sdf_lut_builder``
     - ``fit_node``, ``held_in``
     - in
     - ``F`` of the build and ``H_b[j]`` of the branch
   * - ``sdf_lut_builder``
     - ``clamped``, ``held_node``
     - out
     - Clamped entries and held nodes ``H[j]`` of the last build
   * - ``sdf_lut_builder``
     - ``ws_req``, ``ws_rsp``, ``bank_req``, ``bank_rsp``
     - out, in
     - Workspace reads of ``c_out``, and writes to the engine port of the
       branch's coefficient bank

Sequencing and outcomes
-----------------------

Every unit has the same control interface. ``eng_start_t`` with ``start``
high for one clock names the branch, the capture buffer, the capture
length in words and, for the solver, the operation. The builder's start
carries the operation that left the coefficients in the workspace,
``OP_SOLVE`` or ``OP_LOAD``. The unit answers with ``eng_done_t``, ``done``
high for one clock with the outcome, and accepts a start only while idle.
``cancel`` stops it at once, without a ``done``. A unit takes its settings,
and the accumulator the DPD lags of the branch, at ``start`` and holds them
until ``done``. The outcome codes (``sdf_pkg::outcome_e``) and the
sequencer's action on each are listed in *Job sequencing and adaptation
rules*, section Outcomes.

Alignment
---------

Alignment runs once per slot on the first ``Na`` usable samples and then
serves the aligned stream to the accumulator on every pass. It finds the
delay in three steps. The envelope search finds the lag of the amplitude
correlation, the integer search picks the peak of the complex correlation
within one lag of it, and the fractional search interpolates nine phases
from half a sample below to half a sample above that peak. A delay that the
correlations cannot tell from a fringe is refused as ambiguous.

The feedback delay of a branch does not change while the radio runs, so
once it is known its fringes need not be resolved again. Each branch has a
held delay in eighths of a sample in ``ENG_BR_LAG`` (see *Interface
specification*, section Engine branch registers). You can write it from a
loop delay that you calibrated, and a slot of the branch that ends with
``OUTCOME_OK`` sets it while it is not valid. While it is valid, the
integer delay is the better of the two lags around the held delay, no
side-peak check is made, and the fractional search runs around that lag
(see `Held delay`_).

Usable samples
~~~~~~~~~~~~~~

The lag range has ``D_first = ENG_LAG.FIRST`` (0 to 255) and
``16 * ENG_LAG.BLOCKS`` lags (``BLOCKS`` 1 to 8), so
``D_last = D_first + 16 * BLOCKS - 1``. The usable samples are
``n = 3 .. 3 + Nu - 1`` with

.. code-block:: text

   Nu = N - D_last - 8
   Na = min(2048, Nu)

The start command refuses with ``OUTCOME_BAD_SETTINGS`` in 2 clocks, reading
nothing, when ``BLOCKS`` is 0 or above 8, ``Nu < 512``, ``N`` is above
``CFG.max_capture``, or ``B`` is 0 or above ``CFG.max_basis``. With
``N = 8192`` and lags 0 to 63, ``Nu`` is 8,121 and ``Na`` 2,048. The reset
lags 48 to 111 hold the block's own 62 samples from the DPD input to the
DAC plus up to 48 samples outside the block. You must set ``FIRST`` so that
the loop delay lies inside the range and off its edges.

Envelope search
~~~~~~~~~~~~~~~

The complex correlation of two narrow carriers far apart has fringes next
to the true delay that are almost as high as the peak, while the smoothed
amplitude correlation has one broad peak. The unit therefore forms

.. code-block:: text

   a(n)  = min(floor(sqrt(s.i^2 + s.q^2)), 32767)       s = x(n) or y(n)
   ax(n) = (sum over k = -3 .. 4 of a_x(n + k)) >> 3
   ay(n) = (sum over k = -3 .. 4 of a_y(n + k)) >> 3
   V(D)  = (sum over n = 3 .. 3 + Na - 1 of ax(n) * ay(n + D)) >> 17

for every lag ``D`` of the range, 16 lags per pass. The envelope lag ``De``
is the lag with the largest ``V``, the smallest on a tie. If ``De`` is
``D_first`` or ``D_last``, alignment ends with ``OUTCOME_ALIGN_EDGE``.

Integer delay
~~~~~~~~~~~~~

One pass forms, on 16 MAC lanes for the lags from
``Dc = max(D_first, min(De - 7, D_last - 15))``,

.. code-block:: text

   C(D) = sum over n = 3 .. 3 + Na - 1 of  conj(x(n)) * y(n + D)
   M(D) = (C.re >> 20)^2 + (C.im >> 20)^2

The integer delay ``D*`` is the lag with the largest ``M`` among
``De - 1``, ``De`` and ``De + 1``, the smallest on a tie. If ``D*`` is
``D_first`` or ``D_last``, alignment ends with ``OUTCOME_ALIGN_EDGE``.

A lag ``D`` with ``1 <= |D - D*| <= 5`` is a side peak when ``D - 1`` and
``D + 1`` lie in the pass and ``M(D - 1) < M(D) >= M(D + 1)``. The delay is
ambiguous when a side peak has ``8 * M(D) >= 7 * M(D*)``. Narrow carriers
about 165 MHz or more apart put fringes within 4.5 samples of the peak, and
``D*`` can lie half a sample from the true delay, so the check reaches five
lags.

Held delay
~~~~~~~~~~

The sequencer copies ``ENG_BR_LAG`` of every branch into ``slot_cfg`` with
the other settings in clock ``W``, and the unit takes the copy of the
slot's branch at ``start``. When its ``VALID`` is set, with
``Hd = ENG_BR_LAG.EIGHTHS`` the held delay in eighths and
``Dh = (Hd + 4) >> 3`` the lag nearest it and ``Hl = Hd >> 3`` the lag
at or below it, alignment changes as follows:

- The envelope search runs as usual, but ``De`` is only reported. An
  envelope lag on an edge does not end alignment.
- If ``Dh`` is ``D_first`` or below, or ``D_last`` or above, alignment
  ends with ``OUTCOME_ALIGN_EDGE`` and the delay reads ``8 * Dh``.
- The integer pass runs on the lags from
  ``Dc = max(D_first, min(Dh - 7, D_last - 15))``. ``D*`` is ``Hl`` when
  ``Hd`` is a multiple of 8. Otherwise it is the lag with the larger ``M``
  of ``Hl`` and ``Hl + 1``, the smaller lag on a tie. If ``D*`` is
  ``D_first`` or ``D_last``, alignment ends with ``OUTCOME_ALIGN_EDGE``.
- No side-peak check is made. Instead of the envelope check of
  `Fractional delay`_, the delay is ambiguous if
  ``|8 * D* + p* - 4 - Hd| > 4``.

The fractional search, the quality check, the gain and the stream are the
same with and without a held delay. Both lags lie in the integer pass,
which runs in either case, so the choice adds no pass and the timing is
unchanged. ``held`` in the
result is set when alignment used a held delay.

The phases of either lag reach from ``8 * Hl - 4`` to ``8 * Hl + 12``
eighths, all within 1 1/2 samples of ``Hd``, so a fringe of a spaced pair,
at least 1.8 samples from the peak, cannot be picked. You must set ``Hd``
within 1/4 sample of the loop delay. A slot that sets it writes its own
``delay_eighths``, which meets this wherever the tolerances of
`Accuracy`_ hold.

The two lags bracket ``Hd``, so the phases of the chosen one reach at
least half a sample past ``Hd`` on the side of the loop delay, whatever
the fraction of ``Hd``. A fixed ``D* = Dh`` would not. For example,
``Hd = 132`` (16.5 samples) gives ``Dh = 17``, whose phases start at 16.5,
so a loop delay of 16.3 samples would be found 0.2 sample off in every slot
and every step refused by ``ENG_STEP_LIMIT``. Here ``M(16)`` is the larger,
and phase 6 or 7 of lag 16 reports 16.25 or 16.375. Likewise ``Hd = 131``
(16.375) and a loop delay of 16.6 give ``D* = 17``, found at 16.5 or 16.625
by phase 0 or 1. ``M`` compares the same integer filter at two lags, so the
phase gains of `Fractional delay`_ do not bias the choice.

Fractional delay
~~~~~~~~~~~~~~~~

The last search pass correlates ``x`` with nine interpolated phases of
``y`` around ``D*``. Phase ``p`` (0 to 8) estimates the observation at
``n + D* + (p - 4) / 8``, for I and Q separately:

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
envelope does not support.

Phase 8 lies half a sample above ``D*``, so the phases cover a whole
sample from ``D* - 1/2`` to ``D* + 1/2``. When the fraction of the true
delay lies just above one half, the integer search can pick the lower
integer. Without phase 8 such a delay would be reported at ``D* + 3/8``, up to 1/4
sample off in every slot, and ``ENG_STEP_LIMIT`` would refuse every step
solved from it (see *Job sequencing and adaptation rules*, section Step
limit and drive level).

Phase 8 is not phase 0 of ``D* + 1``, although both estimate the same
sample. It uses the same eight samples as the other phases, with its delay
at their centre, so over the band its gain lies within 0.070% of that of
phase 7, the closest of any two neighbouring phases. Phase 0 of ``D* + 1``
differs from phase 7 by up to 0.60%, which outweighs the fall of the
correlation over 1/8 sample on a single 100 MHz carrier, so a search that
ranked the two would move correct delays by 1/8 sample.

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
   * - 8
     - -426
     - 1762
     - -5170
     - 20219
     - 20217
     - -5170
     - 1762
     - -426

Each phase is a least-squares fit of its delay over ``|f|`` up to 230 MHz,
with a weight of 0.001 up to Nyquist, rounded so that every phase sums to
exactly 32768. Phase 4 is the identity, so ``C_4 = C(D*)``, and phase 8 is
symmetric but for that correction. The table is
generated by ``scripts/gen_align_taps.py``, but the table above is the
definition. Over the band the gains of the phases differ by at most 0.95%,
so the search resolves an eighth of a sample for wide composites but not
for a single narrow carrier, whose correlation falls too little over a
fraction of a sample.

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
   * - 8
     - +0.500
     - 0.994787
     - 1.004095
     - -0.00003
     - -0.00003
     - 1.6831
     - 0.0001
     - 1.5708

The gains of the phases differ by at most 0.95% (0.082 dB) at any one
frequency of the band, and by at most 0.51% below 50 MHz. The largest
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
     - 0.063
   * - -150/20, -50/50, 50/20, 150/50
     - 112.3
     - 0.264
     - 0.889
     - 0
     - 0
     - 0.063
   * - -180/100, -80/100
     - 57.4
     - 0
     - 0.970
     - 0
     - 0
     - 0.063
   * - 0/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.094
   * - 170/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.125
   * - 20/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.125
   * - 140/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 0
     - 0.125
   * - -50/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 37
     - 0.188
   * - 60/100
     - 28.3
     - 0
     - 0.993
     - 0
     - 43
     - 0.188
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
     - 298
     - 1.188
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

The first seven plans meet the conditions of the alignment tolerances
under `Accuracy`_. The next two fail only the centroid condition and meet
the 3/16-sample limit given there. The next three fail only the RMS
bandwidth and meet the wider tolerance given there. The last five fail only the side-peak
condition, with their fringes within 4.5 samples, and every delay that
was not refused lies within 1/8 sample. In the seven plans that meet every
condition, the gain magnitude stayed within 0.43% and the phase within
0.0066 rad, with the phase turned as the tolerance table describes, with
and without a held delay. The
sweep of the pair of 20 MHz carriers at -100 and +100 MHz on eight more
seeds (``--seed 2`` to ``--seed 9``) refused 3,070 of 3,072 delays and
found the other two within 1/8 sample. With ``--held`` the sweep searches
around a held delay equal to the true delay rounded to eighths (see `Held
delay`_). Every delay of the five spaced pairs was then found, none more
than 1/16 sample off, and the plans that meet every condition stayed
within 1/8 sample. The single 20 MHz carrier was refused at 192 delays and
found up to 0.56 sample off at the others.
With ``--held --held-offset 1.5`` or ``-1.5`` the held delay is the true
delay moved by 3/16 sample and rounded to eighths, so it lies 1/8 to 1/4
sample above or below it. The first nine plans then gave the same counts
and largest errors as without a held delay.

Quality
~~~~~~~

With ``Q = ENG_QUALITY`` (Q0.16), alignment ends with ``OUTCOME_ALIGN_WEAK``
unless ``M_p* * 2^16 >= Q * (Ex >> 20) * (Ey >> 20)``. The edge checks come
first. When the quality check passes but the delay is ambiguous, alignment
ends with ``OUTCOME_ALIGN_WEAK`` in the same clock and sets ``ambiguous``.

The inverse gain ``1 / G = Ex * conj(C_p*) / |C_p*|^2`` is formed in FP32
without a divide and put into block floating point, with ``E`` the unbiased
exponent of the larger of ``|g.re|`` and ``|g.im|`` and ``S = 16 - E``:

.. code-block:: text

   cr = fp32(C_p*.re)    ci = fp32(C_p*.im)    ex = fp32(Ex)
   m  = fl(fl(cr * cr) + fl(ci * ci))
   f  = fl(ex * recip(m))
   g.re = fl(cr * f)
   g.im = -fl(ci * f)
   gi = clamp(round_even(g.re * 2^S), -131072, 131071)
   gq = clamp(round_even(g.im * 2^S), -131072, 131071)

If ``S`` falls outside 0 to 63, or ``m`` is zero, alignment ends with
``OUTCOME_ALIGN_WEAK``. The inverse gain is not kept for an ambiguous
delay. ``g``, ``gi``, ``gq``, ``S``, the delay, ``De``, ``held`` and
``ambiguous`` are kept in ``sdf_pkg::align_result_t``, and every field
but ``gi``, ``gq`` and ``S`` is read back per branch.

The unit keeps ``D*`` (9 bits) and ``p*`` (4 bits) apart from the result,
and the aligned stream and ``G`` use them as the search found them. They
are never recovered from the delay, because phase 8 of ``D*`` and phase 0
of ``D* + 1`` report the same delay but filter different samples, with
gains up to 0.60% apart. A model that checks the stream bit-true must keep
the pair in the same way, and the integer delay row of the tolerances is
checked against ``D*``, not against ``ENG_BR_DELAY``.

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
   * - ``OUTCOME_ALIGN_EDGE`` from a held delay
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

``envelope_lag`` holds ``De`` and ``held`` is set for a valid held delay
after every outcome but ``OUTCOME_BAD_SETTINGS``, after which both are zero.

Aligned stream
~~~~~~~~~~~~~~

On each pass request the unit streams the ``Nu`` usable samples in order,
one per clock without gaps, as ``aligned_t`` with ``first`` on sample 3 and
``last`` on the final one, within 16 clocks of the request. For each part

.. code-block:: text

   t.i  = yf.i * gi - yf.q * gq            yf = yf_p*(n)
   t.q  = yf.i * gq + yf.q * gi
   ya   = clamp((t + ((1 << S) >> 1)) >> S, -131072, 131071)
   e(n) = clamp(x(n) - ya, -131072, 131071)

so ``e`` is an 18-bit value on the scale of ``x``. The unit reports ``done``
with ``OUTCOME_OK`` only when the first sample waits at its output, and then
serves pass requests until the next ``start`` or ``cancel``. A pass request
while a pass streams is an assertion failure.

Timing
~~~~~~

An envelope pass takes at most ``Na + 64`` clocks, the integer and
fractional passes ``Na + 32`` each, and the gain and checks at most 200
clocks, so alignment takes at most
``BLOCKS * (Na + 64) + 2 * (Na + 32) + 200`` clocks, 12,808 at default
settings, with or without a held delay. A refusal by the quality check, the
inverse gain or an ambiguous delay ends 24 clocks sooner.

Measured by ``make test TEST_ARGS="-k align_smoke"``, alignment at default
settings took 12,650 clocks against its bound of 12,808, and with 2,048-sample
captures it stayed 124 to 158 clocks inside the bound at two, three and four
blocks.

Basis and correlation accumulator
---------------------------------

Basis terms
~~~~~~~~~~~

Basis term ``t`` (0 to ``B - 1``) is the entry ``ENG_BASIS[t]``, which names
a DPD term ``j`` (0 to 11) and a power ``k`` (0 to 7). The lags ``m_j`` and
``l_j`` come from ``BR_DPD_LAG[j]`` of the branch:

.. code-block:: text

   a(n)     = min(floor(sqrt(x.i^2 + x.q^2)), 32767)     of x(n - l_j)
   p_0      = 131072
   p_k      = (p_(k-1) * a + 16384) >> 15                 k = 1 .. 7
   phi_t(n) = (x(n - m_j) * p_k + 65536) >> 17          I and Q separately

A term with ``j`` above 11 is zero, so a basis table that names ``j`` above
11 or one ``(j, k)`` pair twice gives a singular matrix that the solver
refuses.

Summed samples
~~~~~~~~~~~~~~

The aligned stream begins at sample 3, and the accumulator uses the first
three samples of every pass only to fill its lag lines. Every sum, the
energies included, runs over the ``Nu - 3`` samples ``n = 6 .. Nu + 2``. A
reference model must leave out the same three samples.

Sums
~~~~

Each lane forms ``S = sum over n = 6 .. Nu + 2 of conj(a(n)) * b(n)``
exactly, in 48 signed bits (50 unsigned for the energies), which no capture
can overflow.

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

Pass ``s`` gives lane ``l`` the sum ``q = 32 s + l``. ``Ex`` and ``Ee`` run
on two separate accumulators on every pass but count in the pass count
``ceil((G + 2B + 2) / 32)``, which is 2 at 8 terms, 11 at 24 and 29 at 40.

Passes and results
~~~~~~~~~~~~~~~~~~

The first ``pass_request`` goes out in the clock after an accepted
``start``, and each next one in the clock after the last sample of the
current pass is on ``stream``. Alignment must send the first sample 1 to 16
clocks after the request. A sample reaches the lanes 27 clocks after it is
on ``stream``, and the lane selects of the next pass are filled into a
shadow copy, two lanes per clock, in 16 clocks. A stream sample outside a
pass, a gap inside one and a request after a refused ``start`` are
assertion failures.

At the end of each pass the lanes convert their sums to FP32, unscaled, and
write ``R[i][j]`` at workspace address ``q``, ``r[i]`` at ``820 + i`` and
``h[t]`` at ``980 + t``, in pairs ``q`` and ``q + 1`` on ``ws_req[0]`` and
``ws_req[1]``. A pair whose addresses fall in one bank takes two clocks.
Every word is written once, in the order of ``q``, and a zero sum is
written as ``+0``. ``result`` holds ``Ex`` and ``Ee`` as integers, the bit
position ``L_i`` of the leading one of every ``R[i][i]`` (0 for a zero
sum, and for ``i`` from ``B`` up), and the peak node

.. code-block:: text

   K = max over n = 3 .. Nu + 2 of  min(floor(sqrt(x.i^2 + x.q^2)), 32767) >> 9

the LUT index of the largest amplitude of the slot's stream.

A start with ``B`` of 0 or above ``CFG.max_basis`` ends in the next clock
with ``OUTCOME_BAD_SETTINGS``, writes nothing and zeroes ``result``. Every
other accumulation ends with ``OUTCOME_OK``. After ``cancel`` nothing is
written or requested, and ``result`` keeps its last value.

Timing
~~~~~~

The allowance is ``passes * (Nu + 40)`` clocks, 89,771 at default settings.
With ``d_s`` the clocks from the request of pass ``s`` to its first sample
and ``P`` the write clocks of the last pass, ``done`` comes exactly
``sum over s of (Nu + d_s) + P + 37`` clocks after ``start``. With every
``d_s`` at most 16 this stays within the allowance for ``B`` from 6 to 40.
One pass of 1 to 5 terms (``P`` of 3 to 14) exceeds it by ``d + P - 3``
clocks.

Measured by ``make test TEST_ARGS="-k basis_accum"``, 8 terms over two
passes of 1,001 samples took 2,081 clocks against 2,082 allowed, and 24
terms over 11 passes of 8,121 samples took 89,558 against 89,771.

Solver
------

The solver runs one of four operations. ``OP_SOLVE`` is the slot's solve
and update, ``OP_LOAD`` copies the current coefficients into the workspace
for a software build, ``OP_COMMIT`` stores the built coefficients as the
current ones, and ``OP_ROLLBACK`` returns to the previous ones. It is a
sequencer around one complex FP32 pipeline with 42 complex accumulators and
the reciprocal and reciprocal square root units.

Checks before the solve
~~~~~~~~~~~~~~~~~~~~~~~

In this order:

#. ``Ex = 0`` ends with ``OUTCOME_ILL_CONDITIONED``.
#. ``eps = fl(fp32(Ee) * recip(fp32(Ex)))`` is recorded. If the branch's
   comparison is pending and ``eps > fl(ENG_ERR_RATIO * eps_ref)``, the
   solve ends with ``OUTCOME_ERROR_GREW``. Otherwise the comparison is no
   longer pending.
#. ``L_i < ENG_DIAG_FLOOR`` for any ``i`` below ``B``, or a zero diagonal
   word in the workspace, ends with ``OUTCOME_ILL_CONDITIONED``.

``eps_ref`` is the ``eps`` of the slot whose table is active, stored when
that slot commits. ``normalized_error`` reads zero after check 1 refused.

Scaling and Cholesky decomposition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``k_i = floor(L_i / 2)``, row and column ``i`` are scaled by
``s_i = 2^-k_i`` by subtracting from the exponent of each stored value, so
the scaled diagonal lies in 1 to 4. The system solved is

.. code-block:: text

   A = S R S + lambda I        b = S r        A delta' = b        delta = S delta'

with ``lambda = ENG_LAMBDA``. The diagonal of ``A`` is
``fl(R'[i][i] + lambda)`` with its imaginary part taken as zero. The upper
factor ``U`` with ``A = U^H U`` is computed in place, row by row:

.. code-block:: text

   for j = 0 .. B - 1:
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

A refusal, an infinite pivot included, ends with
``OUTCOME_ILL_CONDITIONED``. Each sum runs over ``k`` in ascending order.

Substitution
~~~~~~~~~~~~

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

``z[i]`` is written to workspace address ``860 + i`` and ``delta'[i]`` to
``900 + i``. ``delta[i] = delta'[i] * 2^-k_i`` by exponent.

Update and step limit
~~~~~~~~~~~~~~~~~~~~~

With ``mu = ENG_MU``, ``c`` the current coefficients and ``recip(fp32(Ex))``
from check 2:

.. code-block:: text

   n2 = 0
   for t = 0 .. B - 1:
       n2 = fl(n2 + fl(fl(delta'[t].re * delta'[t].re) + fl(delta'[t].im * delta'[t].im)))
   step = fl(fl(fl(mu * mu) * n2) * recip(fp32(Ex)))
   c_new[t] = (fl(c[t].re + fl(mu * delta[t].re)), fl(c[t].im + fl(mu * delta[t].im)))

The solve ends with ``OUTCOME_DIVERGING`` unless ``step <= ENG_STEP_LIMIT``
and every ``delta`` and ``c_new`` is finite. ``step`` is the energy that
the damped step adds through the diagonal of ``R``, relative to the
reference energy, and lies between a quarter of and once
``mu^2 * sum R[t][t] |delta[t]|^2 / Ex``. The cross terms of ``R`` are left
out on purpose, because a step from a misaligned or compressed capture is
made of large terms that cancel. Only the bit-true ``step`` is a reference
for the outcome. ``ENG_STEP_LIMIT`` must be positive and finite, because a
negative or NaN limit refuses every step.

Linear gain hold
~~~~~~~~~~~~~~~~

The solver scales ``c_new`` so that the predistorter's linear gain over the
capture, ``sum c_t h[t] / Ex``, equals the constant ``T`` of ``ENG_GAIN_RE``
and ``ENG_GAIN_IM``:

.. code-block:: text

   H = 0
   for t = 0 .. B - 1:
       H = H + c_new[t] * h[t]
   m = fl(fl(H.re * H.re) + fl(H.im * H.im))
   f = fl(fp32(Ex) * recip(m))
   v = (fl(H.re * f), -fl(H.im * f))
   beta = T * v
   c_out[t] = beta * c_new[t]

A zero or non-finite ``m`` or a non-finite ``beta`` ends with
``OUTCOME_DIVERGING``. ``c_out`` is written to addresses ``940 + t``.

Reciprocal and reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both use a seed table of 128 entries of 13 significant bits and two
Newton-Raphson steps on the FP32 units. Their inputs are positive and
normal. With ``a = m * 2^e``, ``m`` in [1, 2) and ``i`` the top 7 fraction
bits of ``m``, and with ``d = m * 2^(2e)``, ``m`` in [1, 4), ``i`` the top 6
fraction bits and ``v = 1`` if ``m >= 2``:

.. code-block:: text

   recip:  r = round(4096 / (1 + (i + 0.5) / 128)) / 4096
           repeat 2 times:  t = fl(m * r);  t = fl(2 - t);  r = fl(r * t)
           recip(a) = r * 2^-e

   rsqrt:  c = (1 + v) * (1 + (i + 0.5) / 64)
           y = round(4096 / sqrt(c)) / 4096
           h = m / 2
           repeat 2 times:  t = fl(y * y);  t = fl(t * h);  t = fl(1.5 - t);  y = fl(y * t)
           rsqrt(d) = y * 2^-e

``round`` is to nearest, ties away from zero. Both results lie within 2 ulp
of the exact value.

Coefficient store
~~~~~~~~~~~~~~~~~

The store keeps the current and previous coefficients of every branch in
FP32, 40 complex words each, in two RAMs of 320 x 32 bits. Word
``80 b + 40 h + t`` holds term ``t`` of half ``h`` of branch ``b``, and the
bit ``CUR`` names the current half. Each branch also has ``C_VALID``,
``PREV_VALID``, ``COMPARE_PENDING`` and ``eps_ref``, reset to zero with
``CUR``. Each half keeps a fit node (6 bits, reset to 63) and 12 held nodes
(7 bits, reset to 64) in flip-flops, and ``fit_node`` and ``held_node``
show those of the current half.

.. list-table:: Operations on the coefficient store
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Effect
   * - ``OP_SOLVE``
     - Reads the current half and writes nothing.
   * - ``OP_LOAD``
     - Copies the current half into workspace ``940 .. 979``.
   * - ``OP_COMMIT`` after a slot
     - Copies workspace ``940 .. 979`` into the other half with
       ``commit_fit`` and ``commit_held`` as its nodes, flips ``CUR``, sets
       ``PREV_VALID`` to the old ``C_VALID``, sets ``C_VALID`` and
       ``COMPARE_PENDING`` and stores ``eps_ref``.
   * - ``OP_COMMIT`` after a software build
     - Stores ``commit_held`` as the held nodes of the current half and
       clears ``PREV_VALID`` and ``COMPARE_PENDING``. Nothing else changes.
   * - ``OP_ROLLBACK`` (engine or ``BR_CMD.ROLLBACK``)
     - Flips ``CUR`` and clears ``PREV_VALID`` and ``COMPARE_PENDING`` if
       ``PREV_VALID`` is set, and clears ``C_VALID`` otherwise.
   * - Host write of the current half
     - Writes the part, sets the fit node to 63 and the held nodes to 64,
       sets ``C_VALID`` and clears ``PREV_VALID`` and ``COMPARE_PENDING``.
   * - Host write of a node word of the current half
     - Sets those nodes only, also while ``C_VALID`` is low.
   * - ``BR_CMD.SWAP``
     - Clears ``C_VALID``, ``PREV_VALID`` and ``COMPARE_PENDING``.

An ``OP_COMMIT`` counts as after a slot only when the last ``OP_SOLVE`` or
``OP_LOAD`` was a successful ``OP_SOLVE`` of the same branch with no
rollback or cancel between, and as after a build when it was a completed
``OP_LOAD`` of the same branch with no other start or cancel between. Any
other commit changes nothing, and every commit ends with ``OUTCOME_OK``.
Terms from ``B`` to 39 of a committed half are zero. The new state shows in
the clock after ``done``, and ``OP_COMMIT`` samples ``commit_fit`` and
``commit_held`` in the clock of its ``done``. The store changes about 22
clocks before the bank flips, which the sequencer's readback hides.

``engine_own`` is high while the engine owns the branch or ``BUILD_BUSY``
is high, and refuses host writes to the current half. ``swap`` and
``rollback`` carry only the software ``BR_CMD`` strobes. Events that meet
on one branch in one clock apply in the order of the operation's own
update, a host write, ``rollback`` and ``swap``.

Host accesses
~~~~~~~~~~~~~

``host_req.addr`` is the word offset from ``0x0C000``, so bits 9:0 are
``{b[1:0], half, t[5:0], part}`` and the bits above must be zero. Terms 62
and 63 of each half are node words, served from the node flip-flops:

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

Held node ``H_b[4 w + k]`` of a word lies in bits ``8 k + 6 .. 8 k``. Other
bits read zero and are ignored on writes, and a held node above 64 is stored
as 64. ``CFG.max_basis`` is at most 40. The solver answers with ``error``
and changes nothing for a branch the build does not have, any other term at
or above ``CFG.max_basis``, set upper bits, a write to the previous half
and a write while ``engine_own`` is high. It accepts a request only while no
operation uses the store and answers with ``ready`` in the next clock.
``OP_LOAD`` and ``OP_COMMIT`` hold the store for 43 clocks and ``OP_SOLVE``
for ``B + 2`` clocks at the start of the update.

Timing
~~~~~~

``OP_SOLVE`` must take at most 6,000 clocks at 24 terms and 18,000 at 40,
and ``OP_LOAD`` and ``OP_COMMIT`` at most 100. The count depends only on
``B`` and where the solve ends.

Measured by ``make test TEST_ARGS="-k solver_smoke"``, ``OP_SOLVE`` took
1,113, 5,375 and 16,695 clocks at 8, 24 and 40 terms, ``OP_LOAD`` and
``OP_COMMIT`` 43, and ``OP_ROLLBACK`` 1.

LUT builder
-----------

The builder evaluates, for each DPD term ``j`` and node ``i``,

.. code-block:: text

   alpha = min(i, L) / 64                          i = 0 .. 63
   P[0] = 1
   P[k] = fl(P[k-1] * alpha)                       k = 1 .. 7
   acc = 0
   for t = 0 .. B - 1 with term j_t = j:
       acc = (fl(acc.re + fl(c[t].re * P[k_t])), fl(acc.im + fl(c[t].im * P[k_t])))

with ``c`` from workspace ``940 .. 979``. Terms at or above ``CFG.max_basis``
and entries with ``j`` above 11 take no part, and a LUT without a basis
entry is zero. Each part of ``acc`` times ``2^16``, rounded to nearest
even, is the entry if both parts lie in -131,072 to 131,071. Otherwise the
entry is clamped in its own phase:

.. code-block:: text

   m     = max(|acc.re|, |acc.im|)
   f     = fl(C * recip(m))                      C = 131071 / 65536
   e.re  = clamp(round_even(fl(acc.re * f) * 2^16), -131071, 131071)
   e.im  = clamp(round_even(fl(acc.im * f) * 2^16), -131071, 131071)

A part that is NaN or of magnitude ``2^126`` or more makes the entry
invalid, and an invalid entry is written as zero.

The fit node ``F`` is the highest node the solve saw, and the node limit
``L`` bounds the polynomial, so every entry above ``L`` copies the entry at
``L``. ``sdf_engine`` sets ``F`` and ``H_b[j]`` at the builder's start:

.. code-block:: text

   F = min(K + 1, 63)    build after OP_SOLVE
   F = F_b               build after OP_LOAD
   L = min(F + M, 63)    M = LUT_NODE_MARGIN = 12

The margin keeps the polynomial above ``F`` because the signal outside the
capture has larger peaks than the capture.

.. list-table:: Entries and the build outcome
   :header-rows: 1
   :widths: 40 30 30

   * - Entry at node ``i`` of LUT ``j``
     - Counted in ``clamped``
     - Outcome of the build
   * - Fits
     - No
     - ``OUTCOME_OK``
   * - Clamped, ``i > F`` or ``i >= H_b[j]``
     - Yes
     - ``OUTCOME_OK``
   * - Clamped, ``i <= F`` and ``i < H_b[j]``
     - Yes
     - ``OUTCOME_DIVERGING``
   * - Invalid
     - No
     - ``OUTCOME_DIVERGING``

``H[j]`` of a build is the lowest node from which every entry of LUT ``j``
up to node 63 is clamped, or ``L + 1`` when the entry at node 63 is not
clamped. The store keeps ``H[j]`` at ``OP_COMMIT``, and it becomes
``H_b[j]`` of the next build. Below ``H_b[j]`` the table in service
followed its polynomial, so a clamp there at or below ``F`` means the fit
asks for more gain than the table holds. From ``H_b[j]`` up the actuator
never applied the polynomial, so a clamp is counted and the slot goes on.
``H_b[j]`` is trusted as stored. A host write of the coefficients sets it
to 64, and a held node of 0 turns the check off for its LUT. To rebuild
coefficients that you read from the window, write the node words back
after the coefficients.

``clamped`` counts an entry when its I write is presented, the copies above
``L`` included. From the clock after ``start`` it reads zero and every
``H[j]`` reads 64, and a ``cancel`` leaves partial values.

The entries are written in the order ``j = 0 .. 11``, ``i = 0 .. 63``, I
before Q, at word address ``{1'b0, j[3:0], i[5:0], part}`` of the engine
port (*DPD and PA protection*, section Coefficient bank). The next write
follows in the clock after ``ready``, and ``done`` comes in the clock after
the ``ready`` of the last write, with the outcome of the table above. A
diverging table is therefore written but never swapped in. A response with
``error`` ends the build with ``OUTCOME_DIVERGING`` in the next clock. On
``cancel`` no new write is presented, and a presented one is held until its
``ready``.

A build must take at most 4,800 clocks at default sizes when the bank never
holds a write. The 1,536 writes take 3,072 clocks. Measured with
``make test TEST_ARGS="-k lut_builder"``, the reset basis table took 3,125
clocks, eight powers on each of LUTs 0 to 2 took 3,897, and all terms on LUT
0 took 4,409.

Workspace
---------

The workspace holds 1,024 complex FP32 words in two single-port banks of
512, selected by address bit 0, with a read latency of one clock. It is
placed in ``sdf_solver``, which lends its write port to the accumulator and
its read port to the builder. The accumulator's two requests in a clock
must address different banks, and it only writes. Two requests in one bank,
a read on ``accum_ws_req[1]`` and a request from a unit that is not running
are assertion failures.

.. list-table:: Workspace layout
   :header-rows: 1
   :widths: 25 75

   * - Addresses
     - Contents
   * - ``0 .. 819``
     - ``R``, upper triangle row by row (row ``i`` starts at
       ``i B - i (i - 1) / 2``), then overwritten by ``U`` with ``w_j`` in
       place of ``U[j][j]``
   * - ``820 .. 859``
     - ``r[i]``
   * - ``860 .. 899``
     - ``z[i]``
   * - ``900 .. 939``
     - ``delta'[i]``
   * - ``940 .. 979``
     - ``c_out[t]`` for the builder and the commit
   * - ``980 .. 1019``
     - ``h[t]``
   * - ``1020 .. 1023``
     - Scratch of the solver

Nothing in the workspace is reset, and every word is written before it is
read in a slot.

Engine wrapper
--------------

``sdf_engine`` holds the observation scheduler, the capture unit and the
four units. The top level places it beside the register file, which holds
the job sequencer.

Its ports carry the sequencer's commands and the units' events, the
settings, the DPD lags and capture inputs of every branch, the coefficient
and capture windows, and the engine port of every branch's coefficient
bank, of which only the branch of the builder's last start sees requests.
The store's ``swap`` and ``rollback`` are the software strobes alone.

Slot time at default sizes
--------------------------

Each unit must meet the bound below at 24 terms, 8,192-sample captures and
lags 0 to 63, against a slot of 147,456 clocks (400 us). These are bounds,
not measurements.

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
same data, with ``Phi`` and ``e`` built bit-true from the captured samples
and solved in float64:

.. code-block:: text

   lambda = 0:   delta_ref = lstsq(Phi, e)
   lambda > 0:   delta_ref = S * lstsq([Phi S; sqrt(lambda) I], [e; 0])

with ``S`` the power-of-two scales. The relative error
``||delta - delta_ref|| / ||delta_ref||`` must not exceed

.. code-block:: text

   bound = 4 sqrt(B) u kappa + 2^-20        u = 2^-24

with ``kappa`` the 2-norm condition number of ``A`` in float64. Rounding
``A`` into FP32 gives a backward error of at most ``sqrt(B) u``, the scaled
Cholesky factor has no growth, and the factor 4 covers its rounding and the
2-ulp error of ``rsqrt``. The worst-case bound of Higham (*Accuracy and
Stability of Numerical Algorithms*, 2nd ed., Theorem 10.4) grows with
``B^2`` and is far from what FP32 solves reach, so it is not used. At 24
terms the bound is 0.012 for ``kappa = 10^4`` and 0.1 near
``kappa = 8 * 10^4``. Above that a solve whose pivots pass is still
accepted with poor accuracy, so you should raise ``ENG_LAMBDA`` for such a
basis.

Alignment must recover the delay and gain of a linear test channel, with
any gain and phase, within the tolerances below when all of these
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
- A plan with an RMS bandwidth below 40 MHz has its power centroid within
  20 MHz of the band centre or at least 140 MHz from it.

A single 100 MHz carrier centred at 0, +-20, +-140 MHz or beyond meets the
last four conditions, and so do the spread and wide composites of the
sweep under `Fractional delay`_. Fringes farther than 4.5 samples from the peak are
left to the envelope search and do not void the tolerances.

.. list-table:: Alignment tolerances
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Tolerance
   * - Integer delay ``D*``
     - The nearest integer to the true delay, or the next one when the
       fraction is within 1/8 of one half
   * - Delay in eighths
     - Within 1/8 sample of the true delay
   * - Gain magnitude ``|G|``
     - Within 2% of the channel gain
   * - Gain phase
     - Within 0.02 rad of the channel phase plus ``2 pi fc (Df - Dt)``,
       with ``fc`` the power centroid of ``x`` in cycles per sample, ``Df``
       the delay found and ``Dt`` the true delay
   * - ``gi``, ``gq`` against ``1 / G`` from float64 on the same ``C_p*``
       and ``Ex``
     - Within ``2^-15`` of the larger part, relative

A plan that fails only the RMS bandwidth, such as one 20 MHz carrier alone,
must be aligned within 1 1/4 samples and the gain limits above, or be
refused with ``OUTCOME_ALIGN_WEAK``. A held delay set on such a plan can be
that far off, and the later slots are then found within 1 3/4 samples or
refused, so you should clear ``VALID`` before the branch carries a wider
plan.

A plan that fails only the side-peak condition, with its local maxima above
the limit at ``1 <= |t| <= 4.5``, must be aligned within the tolerances or
be refused with ``ambiguous`` set. Pairs of 20 MHz carriers at -100 and
+100, -138.24 and +138.24 or -200 and +200 MHz, 50 MHz carriers at -100
and +100 MHz and 100 MHz carriers at -150 and +150 MHz are such plans, and
without a held delay they are adapted seldom or never. With a valid held
delay within 1/4 sample of the true delay the side-peak condition does not
apply. Nothing checks a held delay that you write, and one a fringe off
gives results a fringe off, with ``De`` in ``envelope_lag`` as the only
sign.

With a valid held delay within 1/4 sample of the true delay, the side-peak
condition does not apply. A plan that meets the other conditions must
then be aligned within the tolerances above or be refused with
``OUTCOME_ALIGN_WEAK`` and ``ambiguous`` set, and a plan that also fails
the RMS bandwidth must meet the wider delay limit above or be refused.
Nothing checks a held delay that you write against the capture. A held
delay one fringe off gives a result one fringe off, with ``De`` in
``envelope_lag`` as the only sign of it.

A single 100 MHz carrier centred farther from the band centre than
20 MHz and nearer than 140 MHz meets every condition but the last one. Its
delay in eighths must lie within 3/16 sample of the true delay, and the
other tolerances above apply. The sweep found 37 of 384 delays of a
carrier at -50 MHz and 43 of 384 at +60 MHz more than 1/8 sample off,
largest error 3/16 sample, with the gain within 0.32% and the phase
within 0.0051 rad. The group delay errors of phases 1 to 3 and 5 to 7 and
their gain skew over a band-pass carrier cause it. The step table of *Job
sequencing and adaptation rules*, section Step limit and drive level,
has no row for 3/16 sample. Its steps lie between those of the rows for
1/8 and 1/4 sample, so the reset ``ENG_STEP_LIMIT`` of 1/16 can refuse
such a slot. Such a solve ends with ``OUTCOME_DIVERGING``, so the error
costs adaptation on those delays rather than giving a wrong step.

If another condition does not hold, the tolerances do not apply. A single
carrier narrower than 100 MHz can be found
3/16 sample or more from the true delay. With ``Na = 1,024`` the sweep found
2 of 384 delays of a 100 MHz carrier at 170 MHz 5/32 sample off, and with
the larger part of ``C(D*)`` near 2^29 it found up to 8 of 384 delays 3/16
sample off, so you should expect errors of up to 3/16 sample below these
limits.
