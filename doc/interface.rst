Interface specification
=======================

Silkeborg-DFE is one synchronous block on a single clock. It takes four
carriers per branch on rate-locked AXI4-Stream inputs, sends two samples per
clock per branch to the DAC, and is configured over one APB4 slave port.
Everything that you can see at the ports of ``sdf_top`` and in its register
and memory map is specified here. The arithmetic behind each field is
specified in the documents of the units that use it.

Ports
-----

``NB`` is the branch count of the build (``CFG.num_branches``, 1 to 4) and
``NC`` the carrier count per branch (4). A sample is a 32-bit word with I in
bits 15:0 and Q in bits 31:16, both two's complement.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 368.64 MHz. APB4 runs on the same clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset with synchronized release.
   * - ``s_axis_tdata``
     - in
     - NB x NC x 32
     - Carrier sample ``{Q, I}``, packed as ``[branch][carrier]``.
   * - ``s_axis_tvalid``
     - in
     - NB x NC
     - Carrier sample valid.
   * - ``s_axis_tready``
     - out
     - NB x NC
     - Carrier sample accepted in this clock.
   * - ``dac_data``
     - out
     - NB x 2 x 32
     - Two ``{Q, I}`` samples per branch and clock. Element 0 is the earlier
       sample.
   * - ``dac_valid``
     - out
     - NB
     - The branch is out of reset and out of soft reset.
   * - ``obs_data``
     - in
     - 2 x 32
     - Two ``{Q, I}`` samples per clock from the feedback ADC. Element 0 is
       the earlier sample.
   * - ``obs_valid``
     - in
     - 1
     - Observation samples valid.
   * - ``obs_sw_sel``
     - out
     - log2(NB), at least 1
     - Observation switch select.
   * - ``obs_sw_strobe``
     - out
     - 1
     - Starts the settling of the observation switch.
   * - ``paddr``
     - in
     - 18
     - APB4 byte address (``CFG.apb_addr_w``).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, one per byte of ``pwdata``.
   * - ``pprot``
     - in
     - 3
     - APB4 protection type. It is checked on the host window (see `Byte
       strobes and protection`_).
   * - ``pready``
     - out
     - 1
     - APB4 transfer done.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pslverr``
     - out
     - 1
     - APB4 error response.
   * - ``irq``
     - out
     - NB
     - Level interrupt of each branch.

The job sequencer drives ``obs_sw_sel`` and ``obs_sw_strobe`` (see *Job
sequencing and adaptation rules*).

Timing
------

Carrier inputs
~~~~~~~~~~~~~~

The carrier inputs are rate-locked. A modulo-3 cadence counter, common to
every branch and carrier, counts 0, 1, 2 from the first clock after the
reset release has propagated. In each clock where the count is 0, every
enabled carrier of every branch out of soft reset drives ``s_axis_tready``
high and takes the sample if ``s_axis_tvalid`` is high. In the other clocks,
and for a disabled carrier, ``s_axis_tready`` is low. If ``s_axis_tvalid``
is low when ``s_axis_tready`` is high, the carrier inserts a zero sample and
counts an underflow. The input never waits, so the sender must keep a
sample ready at every third clock.

DAC outputs
~~~~~~~~~~~

Every branch sends two samples on ``dac_data`` in every clock (737.28 Msps),
and the DAC cannot hold them back. ``dac_valid`` of a branch is high while
the branch is out of reset and out of soft reset.

Latency
~~~~~~~

The latency from a carrier's accepting handshake to the DAC output is fixed,
depends on no register and is the same on every branch.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Path
     - Clocks
     - Source
   * - Accepting handshake on ``s_axis_tready`` and ``s_axis_tvalid`` to
       the first DAC sample that contains it
     - 202
     - Measured by the top-level latency test. It is the sum of the unit
       latencies: carrier combiner 19, two CFR stages of 76, DPD actuator
       22 and power monitor 9.

The count runs from the clock of the handshake to the clock in which the
first output pair that depends on that sample is on ``dac_data``.

Reset
-----

``rst_n`` is asynchronous and active low, and its release is synchronized
to ``clk`` in two stages. Until the release has propagated,
``s_axis_tready``, ``pready``, ``dac_valid`` and ``irq`` are low and
``dac_data`` is zero. ``dac_valid`` rises in the third clock after the
release has propagated. Reset returns every register to its reset value and
every counter, sticky flag and pending command to zero. It does not clear
the DPD LUT banks or the pulse tables, which nothing uses after reset
because the actuator starts in bypass and both CFR stages are off. You must
load the pulse tables before you enable CFR.

An APB transfer can start in the first clock after the release has
propagated. A transfer in progress when ``rst_n`` is asserted is abandoned
without a response. If the master keeps ``psel`` and ``penable`` high
through the reset, that first clock is access clock 1 of a new transfer.

Each branch also has a soft reset (``SOFT_RESET`` in ``BR_CTRL``). While it
is set, the branch holds ``s_axis_tready`` and ``dac_valid`` low and
``dac_data`` at zero, and flushes its datapath with zeros. It changes no
register, flag, counter, LUT bank or pulse table and no other branch, and
APB accesses work as usual. ``s_axis_tready`` is low from access clock 5 of
the write that sets ``SOFT_RESET``, and ``dac_valid`` falls and
``dac_data`` is zero from access clock 6. Events of the samples in flight
in access clocks 5 and 6 of the write that sets ``SOFT_RESET`` may or may
not be counted. ``dac_valid`` rises in access clock 6 of the write that
clears it, ``s_axis_tready`` resumes on the common cadence, and
``dac_data`` stays zero until the first sample accepted after the release
reaches it. The NCO phases of the branch restart from zero (see
*Carrier combiner*, section Reset, clear and flush), so you must send
``NCO_SYNC`` again before the branch carries a carrier whose phase relation
to the other branches matters.

APB4 port
---------

Transfers
~~~~~~~~~

The port is an APB4 slave with wait states. The clocks of a transfer are
counted from the first clock of its access phase (the first clock in which
``psel`` and ``penable`` are both high), which is access clock 1.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Access clock
   * - A register read samples the register
     - 3
   * - A register write takes effect (the new value is seen from clock 4)
     - end of 3
   * - A command strobe is high at the branch
     - 4
   * - A memory window request is presented to the memory
     - 4
   * - ``pready`` of a register transfer, and of every access that the
       register file refuses (four wait states)
     - 5
   * - ``pready`` of a pulse table read or write
     - 6
   * - ``pready`` of a DPD LUT write, and of a DPD LUT access that the
       coefficient bank answers with an error
     - 7
   * - ``pready`` of a coefficient window access while the solver's
       coefficient store is free and ``SWAP_BUSY`` of its branch is low
     - 7
   * - ``pready`` of a DPD LUT read
     - 9

``pready`` follows two clocks after the answer of the memory behind a
window. The capture unit answers two clocks after the request (see
*Capture*), and the solver in the clock after it accepts the request (see
`Coefficient window`_). An access that waits in a memory, such as a shadow
write during a swap, ends later by its wait. ``pready`` is high for one clock per
transfer, with ``prdata`` valid for a read and zero for a write and for an
error.

Byte strobes and protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``paddr[1:0]`` is ignored, so every access addresses a whole 32-bit word.

The host window is every address below ``0x20000``, mapped or not, and an
access to it must be privileged and secure (``pprot[0]`` = 1 and
``pprot[1]`` = 0). The operator windows accept any ``pprot``, and
``pprot[2]`` is ignored everywhere.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Window
     - ``pprot[1:0]``
     - Outcome
   * - Host
     - ``2'b01``
     - The access proceeds to the address checks.
   * - Host
     - ``2'b00``, ``2'b10`` or ``2'b11``
     - ``PSLVERR``. The access is refused.
   * - Operator ``g``
     - any
     - The access proceeds to the group check.

An operator window reaches only the carrier registers and pulse tables of
the carriers that ``BR_GROUP`` assigns to its group. ``pprot`` cannot tell
the two operators apart and APB4 carries no manager ID, so the SoC
interconnect or MPU must confine the software of operator ``g`` to its
window at ``0x20000 + 0x10000 * g``. That confinement is the isolation
boundary between the operators.

The protection, address and group checks come before the strobes, so an
access that fails one of them completes with ``PSLVERR`` whatever its
``pstrb``.

On a register write, only the bytes whose ``pstrb`` bit is set are written.
A write-one-to-clear flag or a command bit counts as set only when its data
bit and its byte strobe are both 1. A write to a counter clears it if any
strobe bit is set. A register write with ``pstrb`` at zero therefore sets no
bit, changes nothing and completes without error.

A write to a memory window (pulse table, DPD LUT or coefficient window) must
have ``pstrb`` at ``4'b1111``. Any other strobe, zero included, completes
with ``PSLVERR`` and nothing is written. ``pstrb`` is ignored on reads.

The register file checks ``pprot``, ``paddr`` and ``pstrb`` as the master
holds them, ``BR_GROUP`` as it is in access clock 2, and the branch status
for commands in access clock 3. An access that it refuses writes no
register, clears no flag or counter, issues no command and reaches no
memory, and completes with ``PSLVERR`` in access clock 5 with ``prdata`` at
zero. Reads have no side effects in this block.

Error responses
~~~~~~~~~~~~~~~

A transfer completes with ``pslverr`` high and changes nothing in these
cases. The register file refuses all but the last itself, and the memory
behind a window answers the last.

* A host-window access is not privileged and secure, as given in `Byte
  strobes and protection`_.
* The address is unmapped. This includes the reserved space of every block
  and the branches that the build does not have.
* An operator-window access addresses a carrier (its registers or its pulse
  table) that ``BR_GROUP`` of its branch does not assign to that window's
  group in access clock 2.
* A memory-window write has a strobe other than ``4'b1111``.
* A write to ``BR_CMD`` sets ``SWAP`` or ``ROLLBACK`` while ``SWAP_BUSY`` or
  ``ENGINE_OWN`` of that branch is high in access clock 3, sets ``ROLLBACK``
  while ``ROLLBACK_VALID`` of that branch is low in access clock 3, or sets
  both ``SWAP`` and ``ROLLBACK`` in one write. No bit of that write acts,
  including ``TRIP_CLEAR`` and ``GROUP_TRIP_CLEAR``.
* A write to ``ENG_BR_CMD`` sets ``BUILD`` while the build is refused, as
  given in `Engine branch registers`_.
* A write to the capture window.
* The memory behind a window answers with an error. The DPD LUT window
  answers with an error for a term beyond the last (12 to 15), for a write
  to the active-bank view and for a shadow write while the engine owns the
  branch, as given in `DPD LUT window`_. The coefficient window and the
  capture window answer with an error in the cases given in `Coefficient
  window`_ and `Capture window`_.

A write to a read-only register, or to reserved bits of any register, is
ignored and completes without error. Reserved bits and write-only registers
read as zero.

Every case has the same outcome, so an access that meets several ends the
same way. A memory answers with an error only after every check of the
register file has passed, with the timing of the memory, and leaves its
contents unchanged.

Address map
-----------

``paddr`` is a byte address. The host window reaches everything except the
carrier registers and pulse tables, and each operator window reaches only
the carriers that ``BR_GROUP`` assigns to its group.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Range
     - Window
     - Contents
   * - ``0x00000`` to ``0x00FFF``
     - host
     - Global registers.
   * - ``0x01000 + 0x1000 * b``
     - host
     - Branch registers of branch ``b``, 4 KiB each.
   * - ``0x10000 + 0x4000 * b``
     - host
     - DPD LUT window of branch ``b``, 4,096 words each.
   * - ``0x08000`` to ``0x083FF``
     - host
     - Adaptation engine settings and basis table.
   * - ``0x08400 + 0x100 * b``
     - host
     - Adaptation engine registers of branch ``b``, 256 bytes each.
   * - ``0x0C000 + 0x400 * b``
     - host
     - Coefficient window of branch ``b``, 256 words each.
   * - ``0x0E000`` to ``0x0FFFF``
     - host
     - Capture window, 2,048 words.
   * - ``0x20000 + 0x10000 * g``
     - operator ``g``
     - Carrier registers and pulse tables of the carriers of group ``g``.

Addresses of branches that the build does not have, and every other address
up to ``0x1FFFF``, are unmapped. In an operator window the carrier ``c`` of
branch ``b`` starts at ``0x20000 + 0x10000 * g + 0x1000 * b + 0x100 * c``.
Its registers take offsets ``0x00`` to ``0x1F`` and its pulse table offsets
``0x80`` to ``0xFF``. Offsets ``0x20`` to ``0x7F`` of every carrier and
``0x400`` to ``0xFFF`` of every branch are unmapped. A carrier appears at
the same offset in both operator windows, and only the window of its group
answers.

The access types are RW (read and write), RO (read only), WO (write only,
reads as zero), W1C (reads the flag, a written one clears it) and WC (reads
the count, any write clears it).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 18 12 32

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Description
   * - ``0x000``
     - ``ID``
     - RO
     - ``31:0``
     - ``0x53444645``
     - Block identifier.
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``MAJOR`` (31:16), ``MINOR`` (15:0)
     - ``0x00010000``
     - Register map version 1.0.
   * - ``0x008``
     - ``BUILD0``
     - RO
     - ``BRANCHES`` (7:0), ``CARRIERS`` (15:8), ``CFR_STAGES`` (23:16),
       ``GROUPS`` (31:24)
     - build
     - Build configuration. Each field is the build's
       ``CFG.num_branches``, ``CFG.num_carriers``,
       ``CFG.num_cfr_stages`` and the group count (2).
   * - ``0x00C``
     - ``BUILD1``
     - RO
     - ``CPG`` (7:0), ``DPD_TERMS`` (15:8), ``MEM_DEPTH`` (23:16),
       ``LUT_ENTRIES`` (31:24)
     - build
     - ``CFG.num_cpg``, ``CFG.dpd_terms``, ``CFG.mem_depth`` and
       ``CFG.lut_entries``.
   * - ``0x010``
     - ``BUILD2``
     - RO
     - ``PULSE_SPAN`` (7:0), ``MAX_BASIS`` (15:8), ``MAC_LANES`` (23:16),
       ``APB_ADDR_W`` (31:24)
     - build
     - ``CFG.pulse_span``, ``CFG.max_basis``, ``CFG.mac_lanes`` and
       ``CFG.apb_addr_w``.
   * - ``0x014``
     - ``BUILD3``
     - RO
     - ``MAX_CAPTURE`` (31:0)
     - build
     - ``CFG.max_capture``.
   * - ``0x020``
     - ``IRQ_STATUS``
     - RO
     - ``IRQ`` (NB-1:0)
     - 0
     - The current level of ``irq``.
   * - ``0x024``
     - ``SCRATCH``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - Free for software. It has no effect.
   * - ``0x030``
     - ``NCO_SYNC``
     - WO
     - ``BRANCH`` (3:0), ``CARRIER`` (11:8)
     - 0
     - Loads the NCO phase of carrier ``c`` of branch ``b`` with
       ``BR_NCO_PHASE[c]`` where ``BRANCH`` bit ``b`` and ``CARRIER`` bit
       ``c`` are both set, see `NCO synchronization`_.

In the default build ``BUILD0`` reads ``0x02020404``, ``BUILD1``
``0x40040C08``, ``BUILD2`` ``0x12201840`` and ``BUILD3`` ``0x00002000``.

Branch registers
~~~~~~~~~~~~~~~~

Offsets are from the branch base ``0x01000 + 0x1000 * b``. Carrier ``c``,
stage ``s``, group ``g`` and DPD term ``j`` count from 0. The field formats
are set in *Carrier combiner*, section Group power limit, *CFR peak
detection*, section Settings, *CFR cancellation*, section Settings, and
*DPD and PA protection*, sections DPD actuator and Power monitor and PA
protection.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 20 12 28

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Description
   * - ``0x000``
     - ``BR_CTRL``
     - RW
     - ``SOFT_RESET`` (0)
     - 0
     - Holds the branch datapath in soft reset.
   * - ``0x004``
     - ``BR_CMD``
     - WO
     - ``SWAP`` (0), ``ROLLBACK`` (1), ``TRIP_CLEAR`` (2),
       ``GROUP_TRIP_CLEAR`` (4:3, bit 3 is group 0)
     - 0
     - Commands, see `Commands`_.
   * - ``0x008``
     - ``BR_STATUS``
     - RO
     - ``SWAP_BUSY`` (0), ``ACTIVE_BANK`` (1), ``BYPASS`` (2),
       ``ROLLBACK_VALID`` (3), ``ROLLBACK_BYPASS`` (4), ``TRIPPED`` (5),
       ``GROUP_TRIPPED`` (7:6, bit 6 is group 0), ``ENGINE_OWN`` (8),
       ``GAIN_UNITY`` (9)
     - live
     - Coefficient bank, protection and engine ownership state of the
       branch. ``GAIN_UNITY`` is high while the protection gain of both
       samples of a clock is exactly one. It falls two clocks after
       ``TRIPPED`` rises and rises two clocks after ``TRIPPED`` falls.
   * - ``0x00C``
     - ``BR_GROUP``
     - RW
     - ``CARRIER`` (3:0)
     - 0
     - Bit ``c`` is the operator group of carrier ``c``.
   * - ``0x010``
     - ``BR_EVT_FLAG``
     - W1C
     - event bits
     - 0
     - Sticky event flags, see `Events and interrupts`_.
   * - ``0x014``
     - ``BR_EVT_ENABLE``
     - RW
     - event bits
     - 0
     - A one lets the flag of the same bit raise ``irq[b]``.
   * - ``0x018``
     - ``BR_EVT_PENDING``
     - RO
     - event bits
     - 0
     - ``BR_EVT_FLAG`` and ``BR_EVT_ENABLE``, bit by bit.
   * - ``0x020 + 0x10 * s``
     - ``BR_CFR_THRESHOLD[s]``
     - RW
     - ``VALUE`` (15:0)
     - ``0xFFFF``
     - Peak threshold of stage ``s``. A value of 0 or ``0xFFFF`` turns the
       stage's peak detector off, so the stage is off after reset.
   * - ``0x024 + 0x10 * s``
     - ``BR_CFR_PULSE[s]``
     - RW
     - ``LEN`` (4:0), ``LEAK_SHIFT`` (12:8)
     - ``0x0A08``
     - Pulse main-lobe length and leak rate of the EVM budget accounting.
   * - ``0x028 + 0x10 * s``
     - ``BR_CFR_SHARE[s]``
     - RW
     - ``VALUE`` (15:0)
     - ``0x8000``
     - Share of every carrier's EVM budget given to stage 0. Stage 1
       checks the total cancellation against the full budget and ignores
       its own register.
   * - ``0x02C + 0x10 * s``
     - ``BR_CFR_GUARANTEE[s]``
     - RW
     - ``GROUP0`` (3:0), ``GROUP1`` (7:4)
     - ``0x44``
     - Guaranteed pulse generators of each group in stage ``s``.
   * - ``0x040 + 0x4 * j``
     - ``BR_DPD_LAG[j]``
     - RW
     - ``MEM`` (1:0), ``ENV`` (5:4)
     - see below
     - Memory lag and envelope lag of DPD term ``j``.
   * - ``0x080``
     - ``BR_PROT_WINDOW``
     - RW
     - ``LOG2`` (4:0)
     - ``0x0A``
     - Power monitor window, log2 of its length.
   * - ``0x084``
     - ``BR_PROT_MEAN_LIMIT``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - Mean power limit. Zero turns the check off.
   * - ``0x088``
     - ``BR_PROT_PEAK_LIMIT``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - Peak power limit. Zero turns the check off.
   * - ``0x08C``
     - ``BR_PROT_RAMP``
     - RW
     - ``LEN`` (15:0)
     - ``0x40``
     - Length of the ramp to zero after a trip.
   * - ``0x090``
     - ``BR_GLIM_WINDOW``
     - RW
     - ``LOG2`` (4:0)
     - ``0x0A``
     - Group power window, log2 of its length.
   * - ``0x094 + 0x4 * g``
     - ``BR_GLIM_LIMIT[g]``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - Power limit of group ``g``. Zero turns the check off.
   * - ``0x0A0``
     - ``BR_MEAN_POWER``
     - RO
     - ``VALUE`` (31:0)
     - live
     - Mean power of the last window.
   * - ``0x0A4``
     - ``BR_PEAK_POWER``
     - RO
     - ``VALUE`` (31:0)
     - live
     - Peak power of the last window.
   * - ``0x0A8 + 0x4 * g``
     - ``BR_GROUP_POWER[g]``
     - RO
     - ``VALUE`` (31:0)
     - live
     - Power of group ``g``.
   * - ``0x0B0 + 0x4 * c``
     - ``BR_CARRIER_POWER[c]``
     - RO
     - ``VALUE`` (31:0)
     - live
     - Power meter of carrier ``c``, the same value as ``CAR_POWER``.
   * - ``0x0D0 + 0x4 * c``
     - ``BR_NCO_PHASE[c]``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - Phase that ``NCO_SYNC`` loads into the NCO of carrier ``c``, in
       units of 2\ :sup:`-32` turn.
   * - ``0x100 + 0x4 * c``
     - ``BR_CNT_UNDERFLOW[c]``
     - WC
     - ``VALUE`` (15:0)
     - 0
     - Underflows of carrier ``c``.
   * - ``0x110``
     - ``BR_CNT_SUM_SAT``
     - WC
     - ``VALUE`` (15:0)
     - 0
     - Saturations of the carrier sum.
   * - ``0x114``
     - ``BR_CNT_DPD_SAT``
     - WC
     - ``VALUE`` (15:0)
     - 0
     - Saturations of the DPD actuator output.
   * - ``0x120 + 0x4 * (2 * s + g)``
     - ``BR_CNT_PEAK_DROP[s][g]``
     - WC
     - ``VALUE`` (15:0)
     - 0
     - Peaks of group ``g`` dropped in stage ``s``.
   * - ``0x140 + 0x4 * (4 * s + c)``
     - ``BR_CNT_BUDGET_REFUSAL[s][c]``
     - WC
     - ``VALUE`` (15:0)
     - 0
     - Pulse parts of carrier ``c`` that the budget gate of stage ``s``
       refused or admitted only as a fraction.
   * - ``0x180 + 0x4 * (4 * c + d)``
     - ``BR_CFR_SPILL[c][d]``
     - RW
     - ``SPILL`` (15:0), ``CROSS`` (31:16)
     - 0
     - Energy of carrier ``c``'s pulse that falls in the band of carrier
       ``d`` and the bound of the cross term of the two carriers' pulses
       there, each unsigned Q6.10, for the budget gates of both stages. The
       entries with ``c = d`` read zero and ignore writes.
   * - ``0x1C0``
     - ``BR_CFR_STALE``
     - W1C
     - ``CARRIER`` (3:0)
     - 0
     - Bit ``c`` is set when carrier ``c``'s spill entries are stale, see
       below. A written one clears it.

``ENGINE_OWN`` is high while the job sequencer owns the branch.

``BR_CFR_SPILL`` sits in the host window because it protects one operator's
carriers from the other operator's cancellation. You compute it from the
pulse shapes and carrier frequencies of both groups as *CFR cancellation*,
section Spill between carriers, describes, and rewrite it whenever a
carrier's frequency, bandwidth or pulse table changes. Write it while the
peak detectors of both stages are off, as you do the pulse tables.

An operator write to ``CAR_FREQ``, ``CAR_PULSE_ENERGY`` or a ``CAR_PULSE``
entry of carrier ``c`` while the peak detector of either stage of the branch
is on sets bit ``c`` of ``BR_CFR_STALE``. While the bit is set, the budget
gates charge every entry of row ``c`` and column ``c`` of the spill table
at full scale, so the other carriers stay within their budgets whatever
the operator wrote. Rewrite that row and column and then write a one to the
bit to clear it. Writes while both detectors are off do not set the bit,
because you rewrite the table before you turn a detector on.

Every other offset of the branch block is unmapped. The reset lags of DPD
term ``j`` are ``MEM = j mod 4`` and ``ENV = (j mod 4 + floor(j / 4)) mod 4``.

Carrier registers
~~~~~~~~~~~~~~~~~

Offsets are from the carrier base in the window of the carrier's group.
The formats are set in *Carrier combiner*, sections Carrier arithmetic, NCO
and mixer, and Power meters, and in *CFR cancellation*, section Settings.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 16 12 32

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Description
   * - ``0x00``
     - ``CAR_CTRL``
     - RW
     - ``ENABLE`` (0)
     - 0
     - Enables the carrier.
   * - ``0x04``
     - ``CAR_GAIN``
     - RW
     - ``VALUE`` (15:0)
     - ``0x4000``
     - Gain, Q2.14. The reset value is unity.
   * - ``0x08``
     - ``CAR_FREQ``
     - RW
     - ``VALUE`` (31:0)
     - 0
     - NCO frequency word per 737.28 Msps sample.
   * - ``0x0C``
     - ``CAR_EVM_BUDGET``
     - RW
     - ``VALUE`` (15:0)
     - ``0x0666``
     - EVM budget, Q0.16. The reset value is 2.5%.
   * - ``0x10``
     - ``CAR_CFR_WEIGHT``
     - RW
     - ``VALUE`` (15:0)
     - ``0x2000``
     - CFR weight, Q1.15. The reset value is 0.25, an equal share of
       four carriers.
   * - ``0x14``
     - ``CAR_PULSE_ENERGY``
     - RW
     - ``VALUE`` (15:0)
     - 0
     - Energy of the carrier's pulse shape. You must set it when you load
       the pulse table.
   * - ``0x18``
     - ``CAR_METER_WINDOW``
     - RW
     - ``VALUE`` (3:0)
     - ``0xA``
     - Power meter window.
   * - ``0x1C``
     - ``CAR_POWER``
     - RO
     - ``VALUE`` (31:0)
     - live
     - Power meter result of the last window.
   * - ``0x80 + 0x4 * k``
     - ``CAR_PULSE[k]``
     - RW
     - ``VALUE`` (15:0)
     - not reset
     - Entry ``k`` (0 to 31) of the carrier's pulse table, see `Pulse
       table window`_.

Adaptation engine registers
---------------------------

The engine settings apply to every branch. The job sequencer takes
``ENG_SLOT_LEN`` and the ``ENABLE`` bits in the last clock of a slot, the
scheduler takes ``WEIGHT`` and ``ENG_BOUND`` at the next boundary, and once
a slot has waited for its bank the sequencer copies every other setting for
the whole slot (*Job sequencing and adaptation rules*, section Slot grid).
A write during a slot therefore applies from the next slot. The fields are
specified in *Adaptation engine* and *Capture*. FP32 registers hold IEEE
754 single-precision bits, and a subnormal value acts as zero.

Engine settings
~~~~~~~~~~~~~~~

Offsets are from ``0x08000``. Every offset below ``0x400`` that the table
does not list is unmapped, and so is every ``ENG_BASIS[t]`` with ``t`` at or
above ``CFG.max_basis``.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 22 14 26

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Description
   * - ``0x000``
     - ``ENG_BASIS_COUNT``
     - RW
     - ``COUNT`` (5:0)
     - ``CFG.max_basis``
     - Enabled basis terms ``B``. A slot with 0 or more than
       ``CFG.max_basis`` ends with the bad-settings outcome.
   * - ``0x004``
     - ``ENG_LAG``
     - RW
     - ``FIRST`` (7:0), ``BLOCKS`` (11:8)
     - ``0x430``
     - First lag of the alignment search and its length in blocks of 16
       lags, 1 to 8. The reset value gives lags 48 to 111 (see *Adaptation
       engine*, section Usable samples).
   * - ``0x008``
     - ``ENG_QUALITY``
     - RW
     - ``VALUE`` (15:0)
     - ``0x8000``
     - Least squared normalized correlation of the alignment peak, Q0.16.
   * - ``0x00C``
     - ``ENG_DIAG_FLOOR``
     - RW
     - ``LOG2`` (5:0)
     - ``0x10``
     - A diagonal Gram sum below ``2^LOG2`` refuses the slot as
       ill-conditioned.
   * - ``0x010``
     - ``ENG_LAMBDA``
     - RW
     - FP32 (31:0)
     - 0
     - Regularization on the scaled diagonal.
   * - ``0x014``
     - ``ENG_MU``
     - RW
     - FP32 (31:0)
     - ``0x3F000000``
     - Damping of the update, 0.5 after reset.
   * - ``0x018``
     - ``ENG_PIVOT``
     - RW
     - FP32 (31:0)
     - ``0x37800000``
     - Least Cholesky pivot as a fraction of its diagonal entry,
       ``2^-16`` after reset.
   * - ``0x01C``
     - ``ENG_STEP_LIMIT``
     - RW
     - FP32 (31:0)
     - ``0x3D800000``
     - Largest diagonal energy of the damped step relative to the
       reference energy, 1/16 after reset.
   * - ``0x020``
     - ``ENG_ERR_RATIO``
     - RW
     - FP32 (31:0)
     - ``0x40000000``
     - Growth of the normalized error after a swap that rolls the branch
       back, 2.0 after reset.
   * - ``0x024``
     - ``ENG_GAIN_RE``
     - RW
     - FP32 (31:0)
     - ``0x3F800000``
     - Real part of the linear gain that the engine holds.
   * - ``0x028``
     - ``ENG_GAIN_IM``
     - RW
     - FP32 (31:0)
     - 0
     - Imaginary part of the linear gain that the engine holds.
   * - ``0x030``
     - ``ENG_SLOT_LEN``
     - RW
     - ``LEN`` (19:0)
     - ``0x24000``
     - Slot length in clocks, 400 us (147,456 clocks) after reset.
       Values below 256 act as 256.
   * - ``0x034``
     - ``ENG_SETTLE``
     - RW
     - ``LEN`` (15:0)
     - ``0x733``
     - Settle time of the observation switch in clocks, 5 us (1,843
       clocks) after reset.
   * - ``0x038``
     - ``ENG_BOUND``
     - RW
     - ``BOUND`` (3:0)
     - 4
     - Scheduling bound in slots. 0 acts as 1.
   * - ``0x03C``
     - ``ENG_CAP_LEN``
     - RW
     - ``LENGTH`` (13:0)
     - ``CFG.max_capture``
     - Capture length ``N`` in samples. An odd length, or one below 1,024
       or above ``CFG.max_capture``, ends the slot with the bad-settings
       outcome before the switch.
   * - ``0x040``
     - ``ENG_CLIP``
     - RW
     - ``LEVEL`` (15:0), ``LIMIT`` (31:16)
     - ``0x00007FFF``
     - An observation sample clips when its ``|I|`` or ``|Q|`` is at or
       above ``LEVEL``. More than ``LIMIT`` clipped samples refuse the
       capture with the clipped outcome.
   * - ``0x044``
     - ``ENG_REF_FLOOR``
     - RW
     - ``VALUE`` (31:0)
     - ``0x10000``
     - A capture whose sum of ``|x|^2`` is below ``VALUE * N`` is refused
       with the low-power outcome.
   * - ``0x048``
     - ``ENG_OBS_FLOOR``
     - RW
     - ``VALUE`` (31:0)
     - ``0x10000``
     - The same floor for the sum of ``|y|^2``.
   * - ``0x04C``
     - ``ENG_CAP_HOLD``
     - RW
     - ``HOLD`` (0)
     - 0
     - A retired capture buffer becomes held instead of free.
   * - ``0x050``
     - ``ENG_CAP_PAGE``
     - RW
     - ``BUFFER`` (0), ``STREAM`` (1), ``PAGE`` (3:2)
     - 0
     - Buffer, stream (0 reference, 1 observation) and page of 2,048
       samples that the capture window shows.
   * - ``0x054``
     - ``ENG_CAP_CMD``
     - WO
     - ``FREE`` (1:0)
     - 0
     - A one frees capture buffer 0 (bit 0) or 1 (bit 1) if it is held.
   * - ``0x058``
     - ``ENG_CAP_STATUS``
     - RO
     - ``STATE0`` (2:0), ``STATE1`` (6:4), ``BRANCH0`` (9:8),
       ``BRANCH1`` (13:12)
     - live
     - State of each capture buffer and the branch it was last filled
       from.
   * - ``0x060``
     - ``ENG_SLOT_STATUS``
     - RO
     - ``BUSY`` (0), ``BRANCH`` (5:4), ``COUNT`` (31:16)
     - live
     - ``BUSY`` is high while a slot runs on ``BRANCH``. ``COUNT`` is the
       slot count of the job sequencer, wrapping at 65,536.
   * - ``0x100 + 0x4 * t``
     - ``ENG_BASIS[t]``
     - RW
     - ``TERM`` (3:0), ``POWER`` (6:4)
     - see below
     - DPD branch term ``j`` and power ``k`` of basis term ``t``.

After reset ``ENG_BASIS[t]`` holds ``TERM = t`` and ``POWER = 0`` for
``t`` below 4, and ``TERM = (t - 4) mod 12`` and ``POWER = 1 + floor((t -
4) / 12)`` above. A change of the basis table changes the meaning of every
branch's coefficients, so you must write and build them again before you
enable adaptation.

``ENG_CAP_STATUS`` shows each buffer's state with these codes.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Code
     - State
     - Meaning
   * - 0
     - free
     - The buffer can take the next capture.
   * - 1
     - filling
     - A capture is being written into it.
   * - 2
     - full
     - The capture is complete and waits for alignment.
   * - 3
     - consuming
     - The engine units of the slot read it.
   * - 4
     - held
     - The slot has ended and ``ENG_CAP_HOLD`` kept the buffer for you.

With ``HOLD`` set, each buffer stays held after its slot for you to read
through the capture window. A held buffer takes no capture, so once both
are held every slot ends with the no-buffer outcome until you free one with
``ENG_CAP_CMD``. ``HOLD`` is taken when a buffer is retired, and clearing it
frees no held buffer.

Engine branch registers
~~~~~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x08400 + 0x100 * b``. Every other offset, and the
blocks of absent branches, are unmapped. The readback registers from
``ENG_BR_OUTCOME`` to ``ENG_BR_NERR`` are written at the end of every
adaptation slot on the branch, and a value that the slot did not reach reads
zero. A build writes only ``ENG_BR_OUTCOME``. ``ENG_BR_STATUS`` and
``ENG_BR_NERR_REF`` follow the coefficient store (*Adaptation engine*,
section Coefficient store), but while ``SWAP_BUSY`` is high they hold the
values of the last clock before it rose, apart from ``BUILD_BUSY``. They
change in the clock in which ``ACTIVE_BANK`` and ``BYPASS`` change, so a
read never pairs the coefficients of one table with the other table.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 22 12 26

   * - Offset
     - Register
     - Access
     - Field (bits)
     - Reset
     - Description
   * - ``0x00``
     - ``ENG_BR_CMD``
     - WO
     - ``BUILD`` (0)
     - 0
     - Expands the current coefficients into the shadow bank and swaps.
   * - ``0x04``
     - ``ENG_BR_STATUS``
     - RO
     - ``C_VALID`` (0), ``PREV_VALID`` (1), ``COMPARE_PENDING`` (2),
       ``BUILD_BUSY`` (3), ``CUR`` (4)
     - 0
     - Coefficient state of the branch.
   * - ``0x08``
     - ``ENG_BR_OUTCOME``
     - RO
     - ``CODE`` (3:0), ``CLAMPED`` (13:4), ``COUNT`` (31:16)
     - 0
     - Outcome of the last slot or build, the number of LUT entries that
       its build clamped (see *Adaptation engine*, section LUT builder),
       and the number of outcomes recorded, wrapping at 65,536.
   * - ``0x0C``
     - ``ENG_BR_DELAY``
     - RO
     - ``EIGHTHS`` (11:0), ``ENVELOPE`` (24:16), ``HELD`` (30),
       ``AMBIGUOUS`` (31)
     - 0
     - Delay of the observation in eighths of a sample, the envelope lag
       ``De``, whether the alignment took a held delay, and whether it was
       refused as ambiguous (see *Adaptation engine*, section Alignment).
   * - ``0x10``
     - ``ENG_BR_INV_GAIN_RE``
     - RO
     - FP32 (31:0)
     - 0
     - Real part of the inverse observation gain.
   * - ``0x14``
     - ``ENG_BR_INV_GAIN_IM``
     - RO
     - FP32 (31:0)
     - 0
     - Imaginary part of the inverse observation gain.
   * - ``0x18``
     - ``ENG_BR_X_ENERGY_LO``
     - RO
     - ``VALUE`` (31:0)
     - 0
     - Bits 31:0 of the reference energy ``Ex``.
   * - ``0x1C``
     - ``ENG_BR_X_ENERGY_HI``
     - RO
     - ``VALUE`` (17:0)
     - 0
     - Bits 49:32 of ``Ex``.
   * - ``0x20``
     - ``ENG_BR_E_ENERGY_LO``
     - RO
     - ``VALUE`` (31:0)
     - 0
     - Bits 31:0 of the error energy ``Ee``.
   * - ``0x24``
     - ``ENG_BR_E_ENERGY_HI``
     - RO
     - ``VALUE`` (17:0)
     - 0
     - Bits 49:32 of ``Ee``.
   * - ``0x28``
     - ``ENG_BR_NERR``
     - RO
     - FP32 (31:0)
     - 0
     - Normalized error ``Ee / Ex`` of the last slot.
   * - ``0x2C``
     - ``ENG_BR_NERR_REF``
     - RO
     - FP32 (31:0)
     - 0
     - Normalized error of the slot whose table is active.
   * - ``0x30``
     - ``ENG_BR_CTRL``
     - RW
     - ``ENABLE`` (0), ``WEIGHT`` (7:4)
     - ``0x10``
     - ``ENABLE`` lets the scheduler give slots to the branch, and
       ``WEIGHT`` is its scheduling weight (see *Observation scheduler*).
   * - ``0x34``
     - ``ENG_BR_LAG``
     - RW
     - ``EIGHTHS`` (11:0), ``VALID`` (16), ``PROBE`` (17, RO),
       ``PROBED`` (18, RO)
     - 0
     - Held delay of the observation, in eighths of a sample, whether it
       is a probe delay, and whether a probe slot set it.

``ENG_BR_LAG`` holds the delay around which alignment searches (see
*Adaptation engine*, section Held delay). A slot takes ``EIGHTHS``,
``VALID`` and ``PROBE`` in clock ``W``, so a change applies from the next
slot. A slot that took ``PROBE`` set is a probe slot (*Adaptation engine*,
section Delay probe). ``PROBE`` is set only with ``VALID``, and ``PROBED``
only with ``VALID`` and without ``PROBE``.

A write to ``ENG_BR_LAG`` or ``ENG_LAG`` takes effect in access clock 3 if
at least one of its byte strobes is set. A write with ``pstrb`` at zero
changes nothing and does not count as a write in the rules below. In each
clock the first of these cases that applies changes the register, and every
field that it does not name keeps its value:

#. A write to ``ENG_LAG`` clears ``VALID``, ``PROBE`` and ``PROBED`` of every
   branch, because a held delay may then lie outside the new range.
#. A write to the branch's ``ENG_BR_LAG`` sets ``EIGHTHS`` from its strobed
   bytes (byte 0 for bits 7:0 and byte 1 for bits 11:8) and clears
   ``PROBE`` and ``PROBED``. With byte 2 strobed, ``VALID`` takes bit 16.
   Without it, ``VALID`` keeps its value, unless ``PROBE`` was set, in which
   case ``VALID`` is cleared. A probe delay therefore becomes a held delay
   only when its probe slot succeeds or when you write ``VALID``.
#. The record of an adaptation slot of the branch that reached clock ``W``,
   if no write to the branch's ``ENG_BR_LAG`` or to ``ENG_LAG`` took effect
   from clock ``W`` of that slot to the clock of the record, both included.
   Only the first of these that holds applies:

   a. The slot took ``PROBE`` set, so the probe ends. After
      ``OUTCOME_OK``, ``EIGHTHS`` takes ``EIGHTHS`` of the new
      ``ENG_BR_DELAY``, ``PROBED`` is set and ``PROBE`` is cleared. After
      any other outcome, ``VALID`` and ``PROBE`` are cleared.
   b. ``VALID`` is clear, ``HELD`` of the new ``ENG_BR_DELAY`` is clear and
      the outcome is ``OUTCOME_OK``. ``EIGHTHS`` takes ``EIGHTHS`` of the
      new ``ENG_BR_DELAY`` and ``VALID`` is set.
   c. ``VALID`` is clear, ``HELD`` of the new ``ENG_BR_DELAY`` is clear, the
      outcome is ``OUTCOME_DIVERGING`` from the solver, bits 2:0 of the new
      ``ENG_BR_DELAY.EIGHTHS`` are 3 (phase 7 of ``D*``), and ``D* + 1`` is
      below ``D_last`` of ``ENG_LAG``, with ``D*`` bits 11:3 of that
      ``EIGHTHS``. A probe starts. ``EIGHTHS`` takes the new
      ``ENG_BR_DELAY.EIGHTHS`` plus 1, and ``VALID`` and ``PROBE`` are set.
      ``OUTCOME_DIVERGING`` from the LUT builder starts no probe.

The record is made in clock ``X``, or ``E`` for a swap, in which
``ENG_BR_OUTCOME`` and ``ENG_BR_DELAY`` show the slot (*Job sequencing and
adaptation rules*, section Readback and events). The conditions read the
register as it is in that clock, and the register changes at its end, so
a read whose access clock 3 is ``X + 1`` or later shows the new value. The
record of a slot that stopped before clock ``W``, and that of a build,
changes nothing. Soft reset changes nothing either, so a probe that is set
when the branch is soft reset carries over to the next slot, and a soft
reset during the probe slot ends it with ``OUTCOME_TRIPPED``, which clears
``VALID``.

A valid held delay stays until you write the register or ``ENG_LAG``,
a probe slot fails, or you reset the block. Clear ``VALID`` after a change
to the feedback path, and a successful slot that takes its copy after the
write finds the delay again. Read ``ENVELOPE`` of ``ENG_BR_DELAY`` to check
a delay that you wrote. While ``PROBE`` is set, ``EIGHTHS`` is one eighth
above the delay that the refused slot reported in ``ENG_BR_DELAY``, and
``HELD`` of the next ``ENG_BR_DELAY`` shows that the probe slot took it.
``PROBED`` stays set until a write to the register or to ``ENG_LAG``.

Read ``ENG_BR_OUTCOME`` first. Its ``COUNT`` changes in the same clock as
the other readback registers, so if it reads the same before and after
them, they belong to one slot.

``BUILD`` completes with ``PSLVERR`` and starts nothing when, in access
clock 3, the engine owns the branch, ``C_VALID`` is low, ``BUILD_BUSY`` is
high or ``SWAP_BUSY`` is high. A write without ``BUILD`` or its strobe does
nothing. An accepted ``BUILD`` reaches the sequencer in access clock 4,
``BUILD_BUSY`` is high from the next transfer on, and the build runs when
the engine is next free between slots. It expands the current coefficients
with the basis settings of that time and, if its outcome is ok, swaps the
banks as a software swap would, except that ``C_VALID`` stays set. A build
of coefficients written through the window, with a fit node of 63 and held
nodes of 64, is refused if any entry is clamped, unless you write the node
words after the coefficients. ``BUILD_BUSY`` falls when the swap has
completed or the build has ended without one. The other outcomes of a
build, such as ``OUTCOME_TIMEOUT`` for a slot too short, are given in *Job
sequencing and adaptation rules*, section Software build.

Coefficient window
~~~~~~~~~~~~~~~~~~

The coefficient window of branch ``b`` starts at ``0x0C000 + 0x400 * b``
and holds 256 FP32 words. The word offset ``w = (paddr - base) / 4`` is
``{half, t[5:0], part}``, with ``half`` (bit 7) 0 for the current and 1 for
the previous coefficients, ``t`` the basis term and ``part`` 0 for the real
part. Terms 62 and 63 of each half are the node words, which hold the fit
node and the 12 held nodes of that half (*Adaptation engine*, sections
Coefficient store and LUT builder). The offsets below are those of the
current half, and the previous half's lie ``0x200`` higher.

.. list-table:: Node words
   :header-rows: 1
   :widths: 12 22 14 52

   * - Offset
     - Name
     - Reset
     - Fields
   * - ``0x1F0``
     - ``ENG_COEF_FIT``
     - ``0x0000003F``
     - ``FIT`` (5:0), the fit node ``F_b``
   * - ``0x1F4``
     - ``ENG_COEF_HELD0``
     - ``0x40404040``
     - ``HELD0`` (6:0) to ``HELD3`` (30:24), the held nodes of LUTs 0 to 3
   * - ``0x1F8``
     - ``ENG_COEF_HELD1``
     - ``0x40404040``
     - ``HELD4`` (6:0) to ``HELD7`` (30:24)
   * - ``0x1FC``
     - ``ENG_COEF_HELD2``
     - ``0x40404040``
     - ``HELD8`` (6:0) to ``HELD11`` (30:24)

A held node runs from 0 to 64, and a written value above 64 is stored as
64. Other bits read zero. To save and restore a table, write the node words
back after the coefficients, because a coefficient write sets ``FIT`` to 63
and every held node to 64.

These accesses complete with ``PSLVERR`` and change nothing: any other term
at or above ``CFG.max_basis``, a write to the previous half, and a write to
the current half while the engine owns the branch or ``BUILD_BUSY`` is high.
An accepted coefficient write sets ``C_VALID`` and clears ``PREV_VALID`` and
``COMPARE_PENDING``, and a node word write changes no flag. The strobe rule
applies. Neither half is reset, so you must write every term up to
``CFG.max_basis - 1`` before the first build.

An access waits with ``pready`` low while the solver uses the store and
while ``SWAP_BUSY`` of its branch is high, at most 120 clocks, so a read
returns the coefficients of the table that is active in the clock of its
``pready``. A read that reaches the solver by the clock of the slot-end swap
or the sequencer's rollback (clock ``E`` or ``X``) is served first and
returns the coefficients from before it. Identity coefficients are ``1.0``
(``0x3F800000``) for the basis term with ``TERM`` 0 and ``POWER`` 0, with
both lags of DPD term 0 at 0, and zero for every other term.

Capture window
~~~~~~~~~~~~~~

The capture window holds 2,048 words from ``0x0E000`` to ``0x0FFFF``. Word
``w`` reads sample ``PAGE * 2048 + w`` of the buffer and stream that
``ENG_CAP_PAGE`` selects, as ``{Q, I}``, through the capture unit at word
address ``{BUFFER, STREAM, PAGE, w[10:0]}``. A read of a buffer that is not
held completes with ``PSLVERR``, so the samples never change under you.
Samples beyond the held capture are left from earlier captures. Every write
is refused.

Memory windows
--------------

A memory window forwards each access to a unit's memory and waits for its
answer. The register file adds only the checks of `Error responses`_.

DPD LUT window
~~~~~~~~~~~~~~

The DPD LUT window of branch ``b`` starts at ``0x10000 + 0x4000 * b`` and
holds 4,096 words. Word offset ``w = (paddr - base) / 4`` goes to the
coefficient bank. Bit 11 of ``w`` selects the shadow bank (0) or the
read-only active bank (1), and bits 10:0 are ``{term[3:0], entry[5:0],
part}`` with ``part`` 0 for I. A write takes bits 17:0 of ``pwdata``, and a
read returns the 18-bit entry sign-extended. These accesses complete with
``PSLVERR`` and change nothing:

* a write to the active-bank view,
* any access to terms 12 to 15,
* a write to the shadow bank while the engine owns the branch
  (``ENGINE_OWN`` high).

The entry format, the access timing and the effect of a pending swap are set
in *DPD and PA protection*, section Coefficient bank.

Pulse table window
~~~~~~~~~~~~~~~~~~

Entry ``k`` of the pulse table of carrier ``c`` sits at offset
``0x80 + 0x4 * k`` of the carrier base and goes to the branch's pulse table
at word address ``{c[1:0], k[4:0]}``. A write takes bits 15:0 of
``pwdata``, and a read returns the entry sign-extended (*CFR cancellation*,
section Pulse table).

Memory handshake
~~~~~~~~~~~~~~~~

Each window talks to its memory with ``sdf_pkg::mem_req_t`` and
``mem_rsp_t``. The register file holds ``valid``, ``write``, ``addr`` and
``wdata`` until ``ready``, which may come in the first clock of ``valid``,
and drops ``valid`` in the next clock. The memory presents ``error`` and
``rdata`` with ``ready`` and changes nothing on an error. The register file
has at most one request outstanding over all its windows, while the
coefficient bank can also hold an engine request.

Commands
--------

``BR_CMD`` turns each command bit that a write sets into a one-clock strobe
to the branch in access clock 4 (*DPD and PA protection*, section Swap and
rollback).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bit
     - Effect
   * - ``SWAP``
     - Swaps the shadow and active DPD banks. Outside bypass the active bank
       is first copied into the rollback copy, so it becomes the rollback
       state. In bypass nothing is copied and bypass becomes the rollback
       state (``ROLLBACK_BYPASS`` high). Either way ``ROLLBACK_VALID`` is
       high after the swap.
   * - ``ROLLBACK``
     - Returns the branch to its rollback state. A saved table is copied
       into the shadow bank and the banks swap. A saved bypass state swaps
       the banks and puts the actuator back in bypass. The rollback state
       is kept, so you can roll back again. The command needs
       ``ROLLBACK_VALID`` high, which the first swap after reset sets.
   * - ``TRIP_CLEAR``
     - Clears a PA protection trip and lets the output gain return.
   * - ``GROUP_TRIP_CLEAR``
     - Clears the power trip of each group whose bit is set.

After every reset bank 0 is active, bank 1 is the shadow and
``ROLLBACK_VALID`` is low, so you must load the shadow bank again before the
first swap after a reset.

NCO synchronization
-------------------

A write to ``NCO_SYNC`` loads the NCO phase of every selected carrier on one
common sample boundary, so one carrier can have a known phase on every
branch, as precoding across a 4T4R radio needs. A carrier is selected when
bit ``b`` of ``BRANCH`` and bit ``c`` of ``CARRIER`` are both set with their
strobes. Bits of absent branches are ignored.

The command reaches every combiner in access clock 4. The phase of sample 0
of a selected carrier at the combiner output in access clock 16 is
``BR_NCO_PHASE[c]`` of its branch, and it advances from there by the
carrier's frequency (*Carrier combiner*, section NCO and mixer). That clock
reaches the DAC in access clock 199 on every branch. Branches with the same
``CAR_FREQ`` and ``BR_NCO_PHASE[c]`` then mix the carrier with the same
phase until one is retuned or soft reset. The command has no notion of
absolute time, so to restore the relation after a retune or soft reset of
one branch you sync the carrier on every branch, which steps its phase on
the others.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A carrier that is not selected.
     - Its phase, samples and latency are unchanged.
   * - A selected carrier in traffic.
     - Its phase steps to the loaded value in access clock 16 at the
       combiner output. Latency and the samples of every other carrier are
       unchanged, but the step splatters in the composite for a few samples
       and can reach the band of a neighbouring carrier. Sync a carrier
       before you enable it, or while it carries no traffic, to avoid
       that.
   * - A branch whose ``SOFT_RESET`` is set when the ``NCO_SYNC`` write is
       made.
     - The branch ignores the command. Its NCO phases restart from zero
       after the release.
   * - A write to ``NCO_SYNC`` after the write that clears ``SOFT_RESET``
       has completed, including one that starts in the next clock.
     - The branch takes the command like the others, although its datapath
       still flushes. The loaded phase is kept through the end of the flush
       instead of the restart from zero.
   * - A ``CAR_FREQ`` write after the sync.
     - The phase stays continuous, but the writes to the branches land in
       different clocks, so their phase relation changes. Write the new
       frequencies first and then send ``NCO_SYNC``.

After ``rst_n`` every NCO phase restarts from zero, and a sync in the
first clock after the release acts as after a soft reset.

Events and interrupts
---------------------

Each branch reports events as one-clock strobes. Each sets a sticky flag
in ``BR_EVT_FLAG``, and the repeating events also increment a counter. The
bit positions are the same in ``BR_EVT_FLAG``, ``BR_EVT_ENABLE`` and
``BR_EVT_PENDING``.

.. list-table::
   :header-rows: 1
   :widths: 15 22 30 33

   * - Bits
     - Field
     - Counter
     - Event
   * - 3:0
     - ``UNDERFLOW``
     - ``BR_CNT_UNDERFLOW[c]``
     - Carrier ``c`` had no sample at its cadence clock.
   * - 4
     - ``SUM_SAT``
     - ``BR_CNT_SUM_SAT``
     - The carrier sum saturated.
   * - 5
     - ``DPD_SAT``
     - ``BR_CNT_DPD_SAT``
     - The DPD actuator output saturated.
   * - 6
     - ``SWAP_DONE``
     - none
     - A swap or rollback completed.
   * - 7
     - ``TRIP``
     - none
     - PA protection tripped.
   * - 9:8
     - ``GROUP_TRIP``
     - none
     - Group ``g`` (bit ``8 + g``) exceeded its power limit.
   * - 15:12
     - ``PEAK_DROP``
     - ``BR_CNT_PEAK_DROP[s][g]``
     - A peak of group ``g`` found no generator in stage ``s`` (bit
       ``12 + 2 * s + g``).
   * - 23:16
     - ``BUDGET_REFUSAL``
     - ``BR_CNT_BUDGET_REFUSAL[s][c]``
     - The budget gate of stage ``s`` refused a pulse part of carrier
       ``c`` or admitted only a fraction of it (bit ``16 + 4 * s + c``).
   * - 24
     - ``ENG_OUTCOME``
     - none
     - The job sequencer recorded a slot or build outcome in
       ``ENG_BR_OUTCOME``.
   * - 25
     - ``ENG_SWAP``
     - none
     - The swap that ends a slot or a build completed.
   * - 26
     - ``ENG_ROLLBACK``
     - none
     - The job sequencer rolled the branch back on divergence.

Bits 11:10 and 31:27 are reserved. A flag stays set until you write a one
to it. A counter counts each strobe, holds at 65,535 and returns to zero
when you write to it. ``irq[b]`` is high while any bit of ``BR_EVT_PENDING``
of branch ``b`` is set.

A strobe in clock ``n`` sets its flag and increments its counter at the end
of clock ``n + 1``, and ``irq`` follows one clock later. A strobe in access
clock 2 of a write to ``BR_EVT_FLAG`` or to a counter therefore meets that
write, and ``irq`` falls in access clock 5 of the write that clears the last
pending flag or enable.

Concurrent requests
-------------------

The APB port serves one transfer at a time, so two APB transfers never meet.
The table gives the outcome where an APB transfer meets the hardware, or
where two requests meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - An event sets a flag in the same clock as a write clears it.
     - The flag stays set, because the set wins.
   * - An event increments a counter in the same clock as a write clears
       it.
     - The counter reads 1 afterwards, so the event is kept.
   * - A swap or rollback command while ``SWAP_BUSY`` is high.
     - ``PSLVERR`` and no command acts (see `Error responses`_). The pending
       swap completes as started.
   * - A rollback command while ``ROLLBACK_VALID`` is low.
     - ``PSLVERR`` and no command acts (see `Error responses`_). No swap
       starts, so no ``SWAP_DONE`` follows.
   * - A swap or rollback command while ``ENGINE_OWN`` is high.
     - ``PSLVERR`` and no command acts (see `Error responses`_). The bank
       the engine is filling stays the shadow.
   * - A shadow LUT write while a swap or rollback is pending.
     - The write waits, with ``pready`` low, until the swap has completed,
       and then writes the new shadow bank, unless the engine takes the
       branch while it waits (next row).
   * - A host shadow LUT write while ``ENGINE_OWN`` is high, or one that
       waits for a swap while ``ENGINE_OWN`` rises.
     - ``PSLVERR`` from the coefficient bank, and nothing is written. The
       clocks in which the bank checks ownership are set in *DPD and PA
       protection*, section Coefficient bank.
   * - A group reassignment while a CFR pulse is in flight.
     - The pulse completes with the coefficients latched at its start. The
       rest of the pulse counts towards the partial composite of the new
       group (see *CFR cancellation*, section Cancellation signal).
   * - A carrier retune while a CFR pulse is in flight.
     - The pulse follows the new frequency for the rest of its span.
   * - Soft reset set while a swap or rollback is pending.
     - The swap completes. Soft reset does not touch the coefficient bank.
   * - An operator access to a carrier that a ``BR_GROUP`` write reassigns.
     - They never overlap on the one APB port. The new assignment takes
       effect at the end of access clock 3 of the ``BR_GROUP`` write, so an
       access that starts after that write completes is checked against the
       new assignment, and one that completed before it against the old.
       With several managers, the interconnect's grant order decides.
   * - Two commands in one ``BR_CMD`` write, other than ``SWAP`` with
       ``ROLLBACK``.
     - All of them act in the same clock.
   * - A read of a live register (status, power or counter) in a clock
       where the hardware changes it.
     - The read returns the value of access clock 3.
   * - A pulse table write while a pulse of that carrier is in flight.
     - The pulse uses the new entry from its next count on (see *CFR
       cancellation*, section Pulse generators).
   * - An ``ENG_BR_CTRL`` write that clears ``ENABLE`` while a slot runs
       on that branch.
     - The register takes the write. The slot's build and swap are
       cancelled with the cancelled outcome, and ``ENGINE_OWN`` stays high
       until the slot has stopped. A write that takes effect in the slot's
       last clock is too late, and the swap goes ahead with the ok
       outcome.
   * - An ``ENG_BR_CTRL`` write that sets ``ENABLE`` or changes ``WEIGHT``
       during a slot.
     - ``ENABLE`` is taken in the last clock of the slot and ``WEIGHT`` at
       the next boundary, so both count from the next slot.
   * - ``BUILD`` while a slot runs on that branch.
     - ``PSLVERR``, because the engine owns the branch from the start of
       its slot.
   * - ``BUILD`` while a slot runs on another branch, or before the slot
       of this branch has taken ownership.
     - The build is accepted and runs when the engine is next free between
       slots.
   * - A coefficient window write while ``BUILD_BUSY`` is high or the
       engine owns the branch.
     - ``PSLVERR`` from the solver, and nothing is written.
   * - ``ENG_CAP_CMD.FREE`` of a buffer that the job sequencer retires in
       the same clock.
     - ``FREE`` acts only on a buffer that is held in access clock 3. A
       buffer that the sequencer retires with ``HOLD`` set in that clock
       becomes held and stays held, so you write ``FREE`` again.
   * - ``ENG_CAP_CMD.FREE`` in a clock where the job sequencer moves a
       capture buffer.
     - The free reaches the capture unit in the first clock from access
       clock 4 on in which the sequencer sends it no buffer command. Only
       a free moves a held buffer, so the buffer stays held until then.
   * - A write to an engine setting during a slot.
     - The register takes the write, and the units take it when they next
       start (see `Adaptation engine registers`_).
   * - A coefficient window access or a read of ``ENG_BR_STATUS`` while a
       swap or rollback of that branch is pending.
     - The window access waits until ``SWAP_BUSY`` is low and sees the new
       coefficients, and ``ENG_BR_STATUS`` shows the old state until then,
       as ``BR_STATUS`` does (see `Engine branch registers`_).
   * - An ``ENG_BR_LAG`` write in the clock in which a slot of that
       branch is recorded that would set the held delay, start a probe or
       end one.
     - The write wins, and the register holds the written value with
       ``PROBE`` and ``PROBED`` clear. The slot's ``ENG_BR_DELAY`` shows
       the slot from that clock on.
   * - A slot recorded after a write to ``ENG_BR_LAG`` or ``ENG_LAG`` that
       took effect in or after its clock ``W``, also one that cleared
       ``VALID``.
     - The register keeps the written value, because the slot took its
       copy before the write. A write before clock ``W`` of the slot does
       not stop the record from acting.
   * - ``NCO_SYNC`` while a CFR pulse of a selected carrier is in flight.
     - The pulse follows the new phase for the rest of its span, as the
       carrier does.

Register header
---------------

The C header ``sw/sdf_regs.h`` describes the same map, with every base
address, offset, field shift and mask, reset value and access type.

The tests in ``dv/tests/ctrl`` check the register file against this
document, mostly on ``sdf_ctrl_regs`` without its job sequencer so that the
testbench sets ownership, readback and capture states directly. They cover
wait states, strobes, flags, counters, interrupts, commands, every error
response, ``pprot``, random transfers and refusals, every engine register,
and the one-branch map. ``test_header.py`` checks every register instance
of the header against ``sdf_top``.
