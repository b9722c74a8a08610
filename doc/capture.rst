Capture
=======

The capture unit ``sdf_capture`` records the two streams that the
adaptation engine works on. The reference is the DPD input ``x`` of one
branch and the observation is the feedback receiver's ``obs_data``. Both
arrive two samples per clock and are written into one of two buffers, so
alignment can read one buffer while the other fills. The unit checks every
capture for an invalid observation, a change of the protection gain,
clipping and low power, and reports the outcome to the job sequencer.

A buffer goes through a fixed cycle. The sequencer starts a capture into a
free buffer, consumes the full buffer for alignment and retires it at the
end of the slot. When ``ENG_CAP_HOLD`` is set, a retired buffer is held
instead of freed, and you can read it through the capture window and free
it with ``ENG_CAP_CMD``.

``W`` is the capture length in words (``start.capture_words``) and
``N = 2 * W`` the length in samples. Element 0 of a pair is the earlier
sample.

Ports
-----

.. list-table:: Ports of ``sdf_capture``
   :header-rows: 1
   :widths: 20 8 28 44

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset
   * - ``reference``
     - in
     - ``iq2_t [NB]``
     - DPD input ``x`` of every branch
   * - ``gain_unity``
     - in
     - ``logic [NB]``
     - Protection gain of each branch is at unity
   * - ``obs_data``, ``obs_valid``
     - in
     - ``logic [1:0][31:0]``, ``logic``
     - Two observation samples per clock as ``{Q, I}``, and their valid
   * - ``cfg``
     - in
     - ``cap_cfg_t``
     - ``ENG_CLIP``, ``ENG_REF_FLOOR``, ``ENG_OBS_FLOOR`` and
       ``ENG_CAP_HOLD``
   * - ``start``
     - in
     - ``eng_start_t``
     - ``start`` with ``branch``, ``buffer`` and ``capture_words``, and
       ``cancel``
   * - ``done``
     - out
     - ``eng_done_t``
     - End of a capture with its outcome
   * - ``ctrl``
     - in
     - ``cap_ctrl_t``
     - ``consume`` and ``retire`` strobes on ``ctrl.buffer``
   * - ``stat``
     - out
     - ``cap_stat_t``
     - State and branch of both buffers
   * - ``rd_req``, ``rd_rsp``
     - in, out
     - ``cap_rd_req_t``, ``cap_rd_rsp_t``
     - Alignment read port
   * - ``host_req``, ``host_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``
     - Readback of a held buffer

``NB`` is ``CFG.num_branches``. The structs are type parameters with these
``sdf_pkg`` types as defaults.

Buffers
-------

Each buffer holds ``CFG.max_capture / 2`` words of each stream (4,096 words
of 64 bits at the default size). Word ``w`` holds samples ``2w`` and
``2w + 1``. Every stream of every buffer is its own single-port memory, four
memories of 2 x 2 ``fakeram7_2048x39`` each on ASAP7.

.. list-table:: Buffer states and transitions
   :header-rows: 1
   :widths: 10 14 76

   * - Code
     - State
     - Entered by
   * - 0
     - free
     - ``cancel`` of its capture, ``done`` with a refusal or ``ctrl.retire``
       when ``cfg.hold`` is clear, or ``ctrl.retire`` of a held buffer
   * - 1
     - filling
     - An accepted ``start`` naming the free buffer
   * - 2
     - full
     - ``done`` with ``OUTCOME_OK``
   * - 3
     - consuming
     - ``ctrl.consume`` of a full buffer
   * - 4
     - held
     - ``done`` with a refusal, or ``ctrl.retire`` of a full or consuming
       buffer, when ``cfg.hold`` is set

Only a filling buffer is written, only a consuming buffer is read by
alignment and only a held buffer is read by the host. A transition takes
effect at the edge that samples its trigger, ``stat`` shows it from the next
clock, and ``cfg.hold`` is read at that edge. A ``ctrl`` strobe for a buffer
in any other state changes nothing and is an assertion failure. A one in
``ENG_CAP_CMD.FREE`` becomes a ``ctrl.retire`` of that buffer.

Capture
-------

A start is accepted when the unit is idle, the buffer is free, the branch
is below ``NB`` and ``W`` lies between 1 and ``CFG.max_capture / 2``. The
clip level, clip limit and power floors are taken at that edge. If
``start`` is sampled at edge ``t``, the pairs at edges ``t`` to
``t + W - 1`` are captured, reference and observation in the same clocks.
``done`` is high for one clock after edge ``t + W + 3``, whatever the
outcome.

A start that is not accepted is answered with ``done`` in the next clock
with ``OUTCOME_NO_BUFFER`` (buffer not free) or ``OUTCOME_BAD_SETTINGS``
(branch or ``W`` out of range), and is an assertion failure because the
sequencer checks both first. A start while a capture runs is ignored and is
an assertion failure.

A sample clips when the magnitude of its I or Q part is at or above
``cfg.clip_level``. The energy of a stream is the exact sum of
``I * I + Q * Q`` over its ``N`` samples. The first check that fails is
reported.

.. list-table:: Capture outcomes in order of precedence
   :header-rows: 1
   :widths: 8 28 64

   * - Code
     - Outcome
     - Condition
   * - 14
     - ``OUTCOME_OBS_INVALID``
     - ``obs_valid`` was low at any edge of the capture.
   * - 15
     - ``OUTCOME_GAIN_CHANGED``
     - ``gain_unity`` of the branch was low at any edge of the capture.
   * - 9
     - ``OUTCOME_CLIPPED``
     - More than ``cfg.clip_limit`` observation samples clip.
   * - 10
     - ``OUTCOME_LOW_POWER``
     - Reference energy below ``cfg.ref_floor * N``, or observation
       energy below ``cfg.obs_floor * N``.
   * - 0
     - ``OUTCOME_OK``
     - None of the above.

At the reset value of ``ENG_CLIP`` one sample at 32,767 or at -32,767 and
below refuses the capture.

Cancel
------

``cancel`` at an edge while a capture runs stops it and frees its buffer,
with no ``done``. At any other time it changes nothing, and it never
changes a full, consuming or held buffer. A ``start`` with ``cancel`` in the
same clock starts nothing.

Read ports
----------

``rd_req`` reads word ``ref_addr`` of the reference and word ``obs_addr`` of
the observation of ``rd_req.buffer``. ``rd_rsp.valid`` comes exactly
``CAP_READ_LATENCY`` (2) clocks later. One request per clock is allowed and
there is no backpressure. A request for a buffer that is not consuming, or
for a word at or beyond ``W``, is an assertion failure and reads zero.

The host port serves the capture window. Each 32-bit word is one sample as
``{Q, I}``, and the register file forms the address from ``ENG_CAP_PAGE``
and the window offset.

.. list-table:: Host address (``host_req.addr``)
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 15
     - Must be 0
   * - 14
     - Buffer
   * - 13
     - Stream, 0 for the reference and 1 for the observation
   * - 12:0
     - Sample index

``host_rsp.ready`` is high for one clock, two clocks after the request
first appears, with ``rdata`` valid. A write, a read of a buffer that is not
held, bit 15 set or an index at or above ``CFG.max_capture`` completes with
``host_rsp.error`` and zero data. A sample beyond the held capture reads
whatever the memory holds.

Reset frees both buffers and stops any capture. The memories are not reset.

The unit's assertions check the rules above in simulation: memory writes
only while filling, reads only while consuming, legal states and
transitions, starts only into a free buffer while idle, and a host request
that holds still until its answer. ``dv/tests/engine/test_capture.py``
covers every transition, refusal and cancel.
