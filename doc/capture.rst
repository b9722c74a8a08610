Capture
=======

The capture unit ``sdf_capture`` records the two streams that the
adaptation engine works on. The reference is the DPD input ``x`` of one
branch (the output of its last CFR stage) and the observation is the
feedback receiver's ``obs_data``. Both streams arrive two samples per clock
and are written at that rate into one of two buffers. While one buffer
fills, alignment can read the other. The unit checks every capture for
clipping, low power, an invalid observation and a change of the protection
gain, and reports the result to the job sequencer with the outcome codes of
*Adaptation engine*, section Sequencing and outcomes.

A buffer goes through a fixed cycle. The sequencer starts a capture into
a free buffer, consumes the full buffer for alignment and retires it at the
end of the slot. When you set ``ENG_CAP_HOLD``, a retired buffer is held
instead of freed. You can then read it over APB through the capture window
and free it with ``ENG_CAP_CMD``.

Sample timing follows the convention of *DPD and PA protection*. The pair
that the unit samples at clock edge ``t`` is presented at edge ``t``, and
element 0 is the earlier sample. ``W`` is the capture length in words
(``start.capture_words``) and ``N = 2 * W`` the length in samples.

Ports
-----

The unit has the parameter ``CFG`` (``sdf_pkg::cfg_t``) and takes its
read and host structs as type parameters (``rd_req_t``, ``rd_rsp_t``,
``host_req_t``, ``host_rsp_t``) with the ``sdf_pkg`` types below as
defaults. ``NB`` is ``CFG.num_branches``.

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
     - DPD input ``x`` of every branch, every clock
   * - ``gain_unity``
     - in
     - ``logic [NB]``
     - Protection gain of every branch is at unity
   * - ``obs_data``
     - in
     - ``logic [1:0][31:0]``
     - Two observation samples per clock, each ``{Q, I}``
   * - ``obs_valid``
     - in
     - ``logic``
     - ``obs_data`` is valid in this clock
   * - ``cfg``
     - in
     - ``cap_cfg_t``
     - Clip level and limit, power floors, hold
   * - ``start``
     - in
     - ``eng_start_t``
     - ``start`` strobe with ``branch``, ``buffer`` and ``capture_words``,
       and ``cancel``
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
     - State and branch of both buffers, live
   * - ``rd_req``, ``rd_rsp``
     - in, out
     - ``cap_rd_req_t``, ``cap_rd_rsp_t``
     - Alignment read port
   * - ``host_req``, ``host_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``
     - APB readback of a held buffer

``cfg`` comes from the engine settings registers (``ENG_CLIP``,
``ENG_REF_FLOOR``, ``ENG_OBS_FLOOR`` and ``ENG_CAP_HOLD``). The unit
ignores ``cfg.capture_words`` and takes the length from the start command.

Buffers and memories
--------------------

Each buffer holds ``CFG.max_capture / 2`` words of each stream, 4,096 words
at the default size. Word ``w`` of a stream holds samples ``2w`` (element 0)
and ``2w + 1`` (element 1), each as ``{Q, I}``. Every stream of every buffer
is its own single-port memory behind ``sdf_ram_sp``, so the capture can
write one buffer while alignment reads the other. A memory is used by at
most one port at a time, chosen by the state of its buffer.

.. list-table:: Buffer memories at the default size
   :header-rows: 1
   :widths: 30 20 50

   * - Memory
     - Words x bits
     - ASAP7 implementation
   * - Reference, buffer 0 and 1
     - 4,096 x 64
     - 2 x 2 ``fakeram7_2048x39`` each
   * - Observation, buffer 0 and 1
     - 4,096 x 64
     - 2 x 2 ``fakeram7_2048x39`` each

The four memories take 16 macros in total. The synthesis wrapper picks the
tiling.

Buffer states
-------------

A buffer is in one of the states of ``sdf_pkg::cap_state_e``. Only a
filling buffer is written, only a consuming buffer is read by alignment and
only a held buffer is read over APB. A buffer therefore is never written
again between the end of its capture and its retirement.

.. list-table:: Buffer states
   :header-rows: 1
   :widths: 12 12 76

   * - Code
     - State
     - Meaning
   * - 0
     - free
     - Contents undefined, may be started.
   * - 1
     - filling
     - A capture is writing the buffer.
   * - 2
     - full
     - The capture passed its checks and waits for alignment.
   * - 3
     - consuming
     - Alignment may read the buffer.
   * - 4
     - held
     - Kept for APB readback until you free it.

.. list-table:: Buffer transitions
   :header-rows: 1
   :widths: 14 18 68

   * - From
     - To
     - Trigger
   * - free
     - filling
     - ``start`` naming the buffer, accepted
   * - filling
     - full
     - ``done`` with ``OUTCOME_OK``
   * - filling
     - free or held
     - ``done`` with a refusal, held when ``cfg.hold`` is set
   * - filling
     - free
     - ``cancel``
   * - full
     - consuming
     - ``ctrl.consume``
   * - full, consuming
     - free or held
     - ``ctrl.retire``, held when ``cfg.hold`` is set
   * - held
     - free
     - ``ctrl.retire``

A transition takes effect at the edge that samples its trigger, and
``stat`` shows the new state from the next clock. ``cfg.hold`` is read at
the edge of the transition, not at the start of the capture. ``ctrl``
strobes that name a buffer in any other state change nothing and are
assertion failures. The sequencer turns
a one in ``ENG_CAP_CMD.FREE`` into a ``ctrl.retire`` of that buffer, which
is how you free a held buffer. ``stat.branch`` gives the branch of the last
capture started into each buffer.

Capture
-------

The start command is accepted when the unit is idle, the named buffer is
free, ``start.branch`` is below ``NB`` and ``W`` lies between 1 and
``CFG.max_capture / 2``. The unit takes the clip level, clip limit and
power floors of ``cfg`` at the accepting edge and keeps them until
``done``.

If ``start`` is sampled high at edge ``t``, the pairs presented at edges
``t`` to ``t + W - 1`` are captured. Both streams start in the same clock.
Reference word ``k`` is ``reference[branch]`` at edge ``t + k`` and
observation word ``k`` is ``obs_data`` at the same edge, so the two streams
stay aligned sample for sample. The checks below also use ``obs_valid`` and
``gain_unity[branch]`` at edges ``t`` to ``t + W - 1``.

``done`` is high for one clock after edge ``t + W + 3``, four edges after
the last pair, and the sequencer samples it at edge ``t + W + 4``. The
buffer leaves the filling state at edge ``t + W + 3``. Every capture takes
this time whatever its outcome.

A start that is not accepted is answered with ``done`` in the clock after
edge ``t`` and changes no buffer. It is refused with ``OUTCOME_NO_BUFFER``
when the buffer is not free and with ``OUTCOME_BAD_SETTINGS`` when the
branch or ``W`` is out of range. The sequencer checks both before it starts, so
either case is also an assertion failure. A start while a capture is
running is ignored and is an assertion failure.

Checks and outcomes
-------------------

Four checks are made on every capture. A sample clips when the magnitude of
its I or Q part (0 to 32,768) is at or above ``cfg.clip_level``. The energy
of a stream is the exact sum of ``I * I + Q * Q`` over its ``N`` samples.
When several checks fail, the first one in the table is reported.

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

The first two checks come first because a capture that fails them does not
show the loop as the predistorter drives it, so its clip count and energies
mean nothing. The products ``floor * N`` are exact (46 bits), and a clip
level above 32,768 never clips. At the reset value of ``ENG_CLIP`` an
observation sample clips when a part is at 32,767 or at -32,767 and below,
and one clipped sample refuses the capture.

Cancel
------

``cancel`` high at an edge while a capture is running stops it at once and
frees its buffer, with no ``done``. A cancel at any other time changes
nothing, and it never changes a full, consuming or held buffer. A
``start`` with ``cancel`` in the same clock starts nothing.

Alignment read port
-------------------

The read port follows *Adaptation engine*, section Capture read port.
``rd_req`` reads word ``ref_addr`` of the reference and word ``obs_addr`` of
the observation of buffer ``rd_req.buffer`` in the same clock. The answer
comes on ``rd_rsp`` with ``valid`` high exactly ``CAP_READ_LATENCY`` (2)
clocks later, so a request sampled at edge ``t`` is answered in the clock
after edge ``t + 1``. There is no backpressure, and one request per clock
is allowed. Only a consuming buffer may be read. A request for another
buffer, or for a word at or beyond ``W`` of that buffer's capture, is an
assertion failure. A request for a buffer that is not consuming does not
reach the memory and is answered with zero words.

Host readback
-------------

The host port serves the capture window (*Interface specification*,
section Capture window). The register file forms the request address from
``ENG_CAP_PAGE`` and the window offset. Each 32-bit word is one sample as
``{Q, I}``.

.. list-table:: Host address (``host_req.addr``)
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 15
     - must be 0
   * - 14
     - buffer
   * - 13
     - stream, 0 for the reference and 1 for the observation
   * - 12:0
     - sample index

``host_rsp.ready`` is high for one clock, two clocks after the request
first appears, and ``rdata`` is valid in that clock. The following requests
complete with ``host_rsp.error`` high and ``rdata`` at zero:

* a write,
* a read of a buffer that is not held,
* bit 15 set, or a sample index at or above ``CFG.max_capture``.

A sample beyond the length of the held capture reads whatever the memory
holds.

Reset
-----

Reset frees both buffers, clears ``stat.branch`` and stops any capture.
The memories are not reset, so a buffer's contents are undefined until a
capture has filled it.

Assertions
----------

The module ends with the following concurrent assertions, which are
checked in simulation.

.. list-table:: Assertions of ``sdf_capture``
   :header-rows: 1
   :widths: 100

   * - A buffer memory is written only while its buffer is filling.
   * - A buffer memory is read by alignment only while its buffer is
       consuming, and ``rd_req`` names a consuming buffer and a word below
       the capture length.
   * - Both state codes are legal, and every state change is a transition
       of the table above.
   * - A start is accepted only into a free buffer, and only while no
       capture is running.
   * - A ``ctrl`` strobe names a buffer in a state that it applies to.
   * - The host request holds still until its answer, and is gone in the
       clock after ``ready``.
