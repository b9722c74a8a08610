DPD and PA protection
=====================

Each branch linearizes its power amplifier with a LUT-based generalized memory
polynomial and then guards it with a power monitor. The output ``x`` of the
second CFR stage enters the DPD actuator, which reads its gains from the
coefficient bank of the branch. The actuator output ``u`` passes through the
power monitor and PA protection, whose registered output goes to the DAC.
Three modules make up the path: ``sdf_dpd_actuator``, ``sdf_coef_bank`` and
``sdf_power_protect``.

Samples arrive two per clock. The pair that a unit samples at clock edge
``t`` is presented at edge ``t``. It holds samples ``n = 2t``
(element 0) and ``n = 2t + 1`` (element 1), and a value shown after edge
``t`` is the one a register took at that edge. Unless
said otherwise, ``>>`` below is an arithmetic shift (floor), and every
quantity is an integer.

DPD actuator and coefficient bank
---------------------------------

Actuator
~~~~~~~~

For each sample the actuator computes

.. code-block:: text

   u(n) = sum over j = 0..11 of  x(n - m_j) * G_j(|x(n - l_j)|)

where ``m_j`` is the memory lag and ``l_j`` the envelope lag of branch term
``j`` (``term_cfg[j].mem_lag`` and ``term_cfg[j].env_lag``, 0 to 3 samples)
and ``G_j`` is the interpolated gain read from LUT ``j``. Lags count samples,
so a lag reaches back into the previous clock or the one before it. All
twelve reads of both samples of a clock come from one bank in the same clock.

Amplitude and table address
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The amplitude of a sample is the exact integer square root

.. code-block:: text

   a = floor(sqrt(I*I + Q*Q))            0 <= a <= 46340

computed digit by digit, two result bits per pipeline stage. The amplitude is
clamped to ``ac = min(a, 32767)`` and split into a table index and a
fraction:

.. code-block:: text

   index = ac >> 9                       0 to 63
   f     = ac & 511                      0 to 511

Entry ``i`` of a LUT therefore holds the gain at amplitude ``512 * i``, that
is at ``i / 64`` of full scale. The gain is interpolated between entries
``index`` and ``index + 1``, except that entry 63 is its own upper
neighbour. The gain stays at entry 63 for every amplitude from 32256 up,
including the corners of the I/Q square that the clamp folds onto 32767.

LUT entries and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry is a complex gain with 18-bit two's complement I and Q parts in
Q2.16, so 65536 is unity and the range is -2 to just under 2. With ``E0`` and
``E1`` the entries at ``index`` and ``index + 1`` (or 63 and 63), each part
of the gain is

.. code-block:: text

   G = (E0 * 512 + 256 + (E1 - E0) * f) >> 9

which rounds half up and always lies between ``E0`` and ``E1``. The I and Q
parts are interpolated separately.

A LUT set that makes the actuator an identity has ``(65536, 0)`` in every
entry of term 0, zero in every entry of the other terms, and both lags of
term 0 at 0.

Output
~~~~~~

Each term contributes the exact complex product of the 16-bit sample and the
18-bit gain:

.. code-block:: text

   P_i = x_i * G_i - x_q * G_q
   P_q = x_i * G_q + x_q * G_i

The twelve products of a sample are summed exactly, and each part of the sum
``S`` is rounded and saturated to 16 bits:

.. code-block:: text

   u = clamp((S + 32768) >> 16, -32768, 32767)

The ``saturation`` output is high for one clock, in the clock that ``u``
shows the result, when any part of either sample of that clock was clamped.

Bypass
~~~~~~

After reset, and again after a rollback to the bypass state, the bank
reports bypass and the actuator outputs ``u = x`` exactly, with the same
latency. No saturation is reported in bypass. The bypass flag travels with
the LUT response, so the change into or out of bypass happens between two
clocks, never between the two samples of a clock.

Timing
~~~~~~

The latency of the actuator is 22 clocks. The pair presented at edge
``t`` appears on ``u`` after edge ``t + 21``. The same pair takes its lags
from ``term_cfg`` at edge ``t + 11`` and is computed with the bank state
(active bank and bypass) present after edge ``t + 11``. The latency depends
on no register and not on bypass.

.. list-table:: Actuator pipeline
   :header-rows: 1

   * - Edge
     - Stage
   * - ``t``
     - Input register, zeroed while ``clear`` is high
   * - ``t + 1`` to ``t + 10``
     - Squares, their sum and the square root
   * - ``t + 11``
     - Envelope selection and LUT index on ``lut_req``
   * - ``t + 12``
     - Index and bank state registered in the coefficient bank
   * - ``t + 13``
     - LUT read in the coefficient bank, on ``lut_rsp``
   * - ``t + 14`` to ``t + 16``
     - Interpolation and memory selection
   * - ``t + 17``
     - Complex products
   * - ``t + 18`` to ``t + 20``
     - Sum over the terms and rounding
   * - ``t + 21``
     - Saturation, bypass selection and output register

The bank answers a ``lut_rd_req_t`` after two clocks. Entry ``[s][j][0]`` of
the response is entry ``index[s][j]`` of LUT ``j`` and entry ``[s][j][1]`` is
its upper neighbour, all from the bank named in the response's ``bank``
field.

Soft reset and start of the stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``clear`` is high the actuator takes zeros at its input and discards
every sample in flight. The output after edge ``t + 21`` is zero if
``clear`` was high or ``rst_n`` low at any edge from ``t`` to ``t + 21``.
Otherwise every sample presented at or before the last such edge counts as
zero in the lags, so the first samples after reset or ``clear`` see a history
of zeros. Nothing depends on the contents of the unreset datapath registers.

Coefficient bank
~~~~~~~~~~~~~~~~

The bank holds two LUT banks of 12 LUTs by 64 entries by 36 bits. One bank
is active and feeds the actuator, and the other is the shadow, which you
write. Neither bank is reset. After reset bank 0 is active, so bank 1 is the
shadow.

An entry that has not been written since power-up reads back an undefined
value. Because a write rewrites the whole entry, every term and both parts,
in every replica, the value that such a term reads back can change when
another term or part of the same entry is written. Once an entry has been
written, every term of it reads back the same value until it is written
again. Load every term of a table before you swap it in.

Both banks are stored in RAMs behind the ``sdf_ram_1r1w`` and
``sdf_ram_sp`` wrappers. The point RAMs, which feed the actuator, and the
write and read replicas, called the access replicas below, are replicas of
one another. Each of them contains both banks, with the bank number as the
top address bit, and serves one reader. Every write to the shadow reaches
all of them at the same edge. The rollback copy is a separate RAM. An entry
takes 36 bits, I in the lower 18 bits and Q in the upper 18, and a word of
all terms places term ``j`` in bits ``36j + 35`` to ``36j``.

.. list-table:: Bank storage of one branch
   :header-rows: 1

   * - RAM
     - Wrapper and size
     - Word ``{bank, e}`` holds
     - Read port serves
     - ASAP7 macros
   * - Lower point, one per term ``j`` and sample ``s`` (24)
     - ``sdf_ram_1r1w``, 128 by 36
     - Entry ``e`` of term ``j``
     - The actuator, ``index[s][j]``
     - One ``fakeregfile_128x64`` each
   * - Upper point, one per term ``j`` and sample ``s`` (24)
     - ``sdf_ram_1r1w``, 128 by 36
     - Entry ``e + 1`` of term ``j`` (word 63 is not used)
     - The actuator, ``index[s][j]``
     - One ``fakeregfile_128x64`` each
   * - Write replica
     - ``sdf_ram_1r1w``, 128 by 432
     - Entry ``e`` of every term
     - Shadow writes
     - Seven ``fakeregfile_128x64``
   * - Read replica
     - ``sdf_ram_1r1w``, 128 by 432
     - Entry ``e`` of every term
     - Host reads and the copy into the rollback copy
     - Seven ``fakeregfile_128x64``
   * - Rollback copy (2)
     - ``sdf_ram_sp``, 64 by 216
     - Entry ``e`` of terms 0 to 5, or 6 to 11 (word ``e``, no bank bit)
     - The restore in a rollback
     - One ``fakeram7_64x256`` each

A branch therefore uses 62 ``fakeregfile_128x64`` and two
``fakeram7_64x256`` macros, and no LUT entry is held in flip-flops.

Actuator reads
^^^^^^^^^^^^^^

The read ports of the lower and upper point RAMs serve the actuator at every
edge and nothing else. The bank registers every index of ``lut_req`` at the
edge after the actuator presents it, one register per RAM, and takes
``active_bank`` and ``bypass`` at the same edge, so the index reaches no
macro pin straight from the port. At the next edge the lower RAM of term
``j`` and sample ``s`` is read at ``{bank, index[s][j]}``, with ``bank`` the
registered active bank, and the upper RAM at the same word, except that
index 63 reads word 62. Word 62 of the upper RAM holds entry 63, so entry 63 becomes its
own upper neighbour without a word of its own. The response is taken
straight from the RAM outputs, together with the registered ``bypass`` and
``bank``, so the bank answers a ``lut_rd_req_t`` after two clocks as the
actuator timing above requires.

Every read of one clock uses the same registered bank, and the response
names it, so both samples of a clock and all twelve reads of each sample
come from one bank. Only the shadow half of a RAM is ever written, and a
write takes its bank from ``active_bank`` at the same edge as the lookups
take theirs, so a lookup never reads a word in the clock that it is written.
The formal proof of the bank checks both in every reachable state.

Address map and access timing
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

You reach the bank through a word window of 4,096 words. The word address
is ``{window, term[3:0], entry[5:0], part}`` with ``part`` 0 for I and 1
for Q.

.. list-table:: Coefficient window
   :header-rows: 1

   * - Address bits
     - Meaning
   * - 15:12
     - Must be 0
   * - 11
     - 0 for the shadow bank (read and write), 1 for the active bank (read
       only)
   * - 10:7
     - Term, 0 to 11
   * - 6:1
     - Entry, 0 to 63
   * - 0
     - Part, 0 for I and 1 for Q

A write takes bits 17:0 of the data and a read returns the 18-bit value
sign-extended to 32 bits. The following accesses complete with ``error``
set, change nothing and return zero: any address with a nonzero bit in
15:12, any term from 12 to 15, any write to the active bank, and a shadow
write while ``engine_own`` is high.

The request is held with ``valid`` high until the clock in which ``ready``
is high, which is never the first clock of ``valid``. The response lasts one
clock, and ``error`` and ``rdata`` are valid in it.

.. list-table:: Access timing
   :header-rows: 1

   * - Access
     - ``ready`` after the edge that accepts it
   * - Refused access
     - The same edge, even while a swap is pending
   * - Write
     - The same edge, and the RAMs take the write two edges later
   * - Read
     - Two edges later, with the contents that the bank held just after
       the accepting edge, including a write accepted at that same edge

An access other than a refused one is accepted only at an edge where
``busy`` is low and neither ``swap`` nor ``rollback`` is sampled high.
Otherwise it waits, and a command that arrives in the same clock as an
access goes first. A shadow write therefore never lands in the middle of a
swap. It waits and then writes the new shadow, which is the bank that was
active before the swap. The register file sends commands and accesses
through the one APB port, so no second command arrives while an access
waits.

Every refusal check, the one on ``engine_own`` included, is made again at
every edge while a request waits. A host write that waits through a swap is
refused at the first edge at which ``engine_own`` is high, and a waiting host
write and a waiting engine write are never both accepted.

The engine port (``engine_req``, ``engine_rsp``) writes the shadow with the
same address map and timing as a host write, but only while ``engine_own`` is
high. Engine reads, engine writes to the active bank or to an unmapped
address, and engine writes while ``engine_own`` is low complete with
``error``. Host and engine writes are never accepted at one edge, because
``engine_own`` admits only one of them.

While ``engine_own`` is high, the register file refuses ``SWAP`` and
``ROLLBACK`` with ``PSLVERR``, and the only command that reaches the bank is
the swap that the engine requests after its last write has completed. An
engine write waits on a swap only if ``engine_own`` rose while the swap was
pending. It is then accepted at edge ``k + 66`` at the earliest and lands in
the new shadow, which is the bank that the engine chooses as its target once
the swap has completed.

Shadow writes
^^^^^^^^^^^^^

The ASAP7 register file macro has a per-bit write mask, but
``sdf_ram_1r1w`` does not bring it out and always writes a whole word. One
part of an entry sits in three kinds of word: the lower point word ``e``, the
upper point word ``e - 1`` and the 432-bit word ``e`` of both access
replicas. A write of part ``p`` of entry
``e`` of term ``j``, accepted at edge ``a``, therefore reads before it
writes:

1. At edge ``a`` the bank registers the write, so no port drives a pin of
   the write replica.
2. At edge ``a + 1`` the write replica is read at ``{shadow, e}``.
3. In the next clock the new 18 bits replace part ``p`` of term ``j`` in the
   word read.
4. At edge ``a + 2`` the merged word is written to both access replicas at
   ``{shadow, e}``, and its 36 bits of term ``j`` to the lower point RAMs of
   term ``j`` (both samples) at ``{shadow, e}`` and, for ``e`` of 1 or more,
   to the upper point RAMs of term ``j`` at ``{shadow, e - 1}``.

Every replica takes the write at the same edge, so all replicas agree after
every edge. The two-clock delay cannot be seen at the ports outside a reset.
A host read accepted at edge ``a + 2`` or later reads the read replica at
``a + 3`` or later, a rollback sampled at ``a + 1`` restores its first entry
at ``a + 3``, and a swap sampled at ``a + 1`` shows the shadow to the
actuator only after its flip.

Two reads can meet a write that is still in flight, and the bank forwards
the merged word in both cases:

* Writes from one port are at least two clocks apart, but a host write and
  an engine write can be accepted at consecutive edges when ``engine_own``
  changes. The second write then reads the write replica at the edge at
  which the first one is written. If both have the same bank and entry, the
  second write merges into the first write's merged word instead of the RAM
  output.
* A host read accepted at the same edge as an engine write reads the read
  replica while the write is merged, and one accepted at the edge after it
  reads at the edge at which the write lands. If the bank and entry match,
  the read takes its term and part from the merged word in both cases.

The RAM models return an unknown word for a read of a word that is written at
the same edge, so a missing forward shows up in simulation.

Host reads
^^^^^^^^^^

A host read accepted at edge ``a`` latches its bank (the active or the shadow
bank at that edge), term, entry and part. The read replica is read at
``{bank, e}`` at edge ``a + 1``, the 18 bits of the term and part are
registered at edge ``a + 2``, and ``ready`` is high after that edge, as in
the access timing table.

Swap and rollback
~~~~~~~~~~~~~~~~~

``swap`` and ``rollback`` are single-clock commands. The register file
refuses both while ``busy`` is high, so the bank never sees one then, and an
assertion checks that. If both arrive in one clock, the rollback is taken
when ``rollback_valid`` is high, whether the rollback state is a table or
bypass, and the swap otherwise. A rollback while
``rollback_valid`` is low does nothing here, and the register file refuses
such a command with ``PSLVERR``.

Every swap and rollback flips the active bank exactly 65 clocks after its
request, whatever its kind. With the command sampled at edge ``k``:

* ``busy`` is high after edges ``k`` to ``k + 64``.
* After edge ``k + 65`` the active bank, ``bypass`` and the rollback flags
  show the new state, ``busy`` is low, and ``swap_done`` is high for one
  clock.
* Every pair presented to the actuator at edge ``k + 54`` or later uses the
  new state, and every earlier pair the old one.
* A waiting access is accepted at edge ``k + 66`` at the earliest.

.. list-table:: Kinds of swap
   :header-rows: 1

   * - Command and state
     - Work during the 65 clocks
     - State after the flip
   * - ``swap`` outside bypass
     - Copies the active bank into the rollback copy, ``rollback_valid``
       low from edge ``k``
     - ``bypass`` low, ``rollback_valid`` high, ``rollback_bypass`` low
   * - ``swap`` in bypass
     - None
     - ``bypass`` low, ``rollback_valid`` high, ``rollback_bypass`` high
   * - ``rollback``, ``rollback_bypass`` low
     - Copies the rollback copy into the shadow
     - ``bypass`` low, rollback flags unchanged
   * - ``rollback``, ``rollback_bypass`` high
     - None
     - ``bypass`` high, rollback flags unchanged

A swap makes the old active bank the shadow. A rollback with a table as its
rollback state installs the saved table while the rollback copy keeps it, so
you can roll back again. A rollback to bypass copies nothing and flips the
banks as well, and the actuator then passes ``x`` unchanged as after reset.
The first swap after reset copies nothing and records bypass as the rollback
state, so the rollback copy never holds a bank that was never written.

The active bank cannot be copied through the lookup RAMs, because their read
ports are busy at every edge. The copy reads the read replica instead, and
the restore writes every replica. Both move one entry of all 12 terms per
clock, for ``e`` from 0 to 63:

.. list-table:: Copy and restore, command at edge ``k``
   :header-rows: 1

   * - Kind
     - Read at edge ``k + 1 + e``
     - Write at edge ``k + 2 + e``
   * - Copy (``swap`` outside bypass)
     - Read replica at ``{active_bank, e}``
     - Rollback copy word ``e``
   * - Restore (``rollback`` to a table)
     - Rollback copy word ``e``
     - Every replica, as for a shadow write of all 12 terms of entry ``e``

The last copy or restore write is at edge ``k + 65``, the edge of the flip.
The bank registers the new active bank with the indices at edge ``k + 66``,
and the first actuator read of the new bank is at edge ``k + 67``. No access
is accepted from edge ``k`` to edge ``k + 65``, and a write accepted at edge
``k - 1`` lands in the shadow at edge ``k + 1``. The first copy read at that
edge takes the active bank, and the first restore write follows at edge
``k + 2``. A read accepted at edge ``k - 1`` uses the read replica at edge
``k``, so it never meets the copy.

The following cases show the sequence at its edges:

* A shadow write presented in the clock after a swap sampled at ``k`` waits
  and is accepted at edge ``k + 66``. It reads the write replica at
  ``k + 67`` and lands at ``k + 68`` in the new shadow, which is the old
  active bank. The rollback copy was complete at ``k + 65``.
* A rollback right after a swap is sampled at edge ``k + 66`` at the
  earliest. Its first restore read of the rollback copy is at ``k + 67``,
  after the last copy write at ``k + 65``.
* A host write that waits through a swap while ``engine_own`` rises at edge
  ``k + 30`` is refused at that edge. An engine write presented after that
  edge waits and is accepted at ``k + 66``.

Reset
~~~~~

The branch soft reset does not reach the bank. ``rst_n`` resets the bank
control but not the RAMs, so after a reset in any clock of a swap or
rollback:

* The pending swap or rollback is dropped, ``busy`` is low, bank 0 is
  active, ``bypass`` is high and ``rollback_valid`` and ``rollback_bypass``
  are low.
* Bank 1 is the shadow after every reset, whichever bank was active before.
  It can hold the table that was active, the table that was about to be
  swapped in, or a partly restored table. You must reload bank 1 before the
  first swap after a reset.
* A rollback cut short restores each entry in every replica or in none,
  because all words of an entry are written at one edge.

A write accepted at edge ``a`` is lost if ``rst_n`` is asserted before edge
``a + 2``, where the RAMs would take it. It is then missing from every
replica, so the replicas still agree.

An access presented in the first clock after reset is accepted at once.

Power monitor and PA protection
-------------------------------

Measurement
~~~~~~~~~~~

The monitor measures the power ``p = I*I + Q*Q`` of each sample of ``u``,
in LSB squared of the 16-bit sample, from 0 to 2\ :sup:`31`. It collects the
samples in consecutive windows of ``2^W`` samples, with ``W`` the value of
``cfg.window_log2`` clamped to the range 1 to 24. At the end of each window
it shows

.. code-block:: text

   mean_power = floor(sum of p over the window / 2^W)
   peak_power = largest p in the window

and holds both until the next window ends. Both read zero after reset and
``clear``.

A pair presented at edge ``t`` is measured only if ``clear`` is low and
``rst_n`` high at every edge from ``t`` to ``t + 4``. The first measured pair
after a reset or ``clear`` starts a window. ``W`` and ``cfg.mean_limit`` are
taken when the first pair of a window is measured and hold for that window.
The results of a window whose last pair was presented at edge ``t`` appear
after edge ``t + 5``.

Trip
~~~~

A measured pair presented at edge ``t`` is over the limit if either

* the power of one of its samples exceeds ``cfg.peak_limit``, or
* the sum of ``p`` over the current window, up to and including this pair,
  exceeds ``cfg.mean_limit * 2^W``. The mean trips as soon as it is certain to
  exceed ``cfg.mean_limit``, without waiting for the end of the window.

A limit of zero disables its check. If the branch is not tripped, a pair
over the limit trips it at edge ``t + 5``. ``trip`` is then high for one
clock, ``tripped`` goes high and the gain ramp starts from its first sample.
Only the branch of the monitor is affected.

``trip_clear`` at edge ``e`` clears ``tripped`` at that edge if the cause of
the trip has gone. The clear is refused while the cause persists, that is,
when either

* the pair presented at edge ``e - 5`` is over the limit, or
* the sum of the last window whose results were shown before edge ``e``
  exceeded ``cfg.mean_limit * 2^W`` of that window.

A refused clear leaves the branch tripped and sets the gain to zero for the
pair presented at edge ``e - 5`` and every later pair, until a
``trip_clear`` is accepted. ``trip`` is high for one clock, as for a new
trip, so you can count refused clears with the trips. Issue ``trip_clear``
again once the level is back under the limit. A pair over the limit after an
accepted clear is a new trip, with a new ramp from unity.

Gain ramp
~~~~~~~~~

The gain of the pair presented at edge ``t`` is set by the state after
edge ``t + 5``. While the branch is not tripped the gain is unity (65536).
When a pair at edge ``t`` trips the branch, the ramp starts with the earlier
sample of that same pair, so no sample after the offending one leaves at
full gain. The first reduced sample leaves on ``dac`` 9 clocks after its
pair entered the monitor, the same as every other sample.

The ramp takes its length ``L`` and step ``s = floor(65536 / L)`` at the
trip and keeps them until the next trip. Ramp sample ``r`` (0 for the
earlier sample of the offending pair, counting on through later pairs) has
the gain

.. code-block:: text

   g(r) = 65536 - (r + 1) * s     if r + 1 < L
   g(r) = 0                       otherwise

A ramp length of 0 or 1 cuts the output at once. The gain of a tripped
branch never rises and never exceeds unity. Once it reaches zero it stays at
zero until an accepted ``trip_clear`` at edge ``e``, which brings back unity
at once for the pairs presented at edge ``e - 5`` and later.

The step comes from a serial divider that reruns every 17 clocks, and a trip
takes ``L`` and ``s`` together from the last finished division. A new
``cfg.ramp_len`` therefore applies to trips at least 34 clocks after its
change or after the end of reset. A trip earlier than that after reset takes
a length of 0 and cuts the output at once. You can write ``cfg.ramp_len`` at any
time, because a ramp in progress or finished keeps the length it started
with.

The DAC output is, for each part of each sample,

.. code-block:: text

   dac = (u * g + 32768) >> 16

which equals ``u`` at unity gain.

Output and soft reset
~~~~~~~~~~~~~~~~~~~~~

The pair presented at edge ``t`` leaves on ``dac`` after edge ``t + 8``,
a latency of 9 clocks. ``dac`` is a register that is zero while ``rst_n`` is
low. After edge ``t + 8`` it is zero if ``clear`` was high or ``rst_n`` low
at any edge from ``t`` to ``t + 8``. ``clear`` also returns the window, the
results, ``tripped`` and the ramp to their reset state. It does not
restart the divider of the ramp step.

Branch latency
~~~~~~~~~~~~~~

From the actuator input to the DAC the path takes 31 clocks, 22 in the
actuator and 9 in the monitor, in every configuration.

Ports
-----

.. list-table:: Ports of ``sdf_dpd_actuator``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset
   * - ``clear``
     - in
     - Branch soft reset
   * - ``x``
     - in
     - ``sdf_pkg::iq2_t``, two input samples
   * - ``term_cfg``
     - in
     - Memory and envelope lag of each of the 12 terms
   * - ``lut_req``
     - out
     - ``sdf_pkg::lut_rd_req_t``, one index per sample and term
   * - ``lut_rsp``
     - in
     - ``sdf_pkg::lut_rd_rsp_t``, entries, bypass and bank, two clocks later
   * - ``u``
     - out
     - ``sdf_pkg::iq2_t``, two output samples
   * - ``saturation``
     - out
     - Single-clock event, an output part was clamped

.. list-table:: Parameters of ``sdf_coef_bank``
   :header-rows: 1

   * - Parameter
     - Type in the branch
   * - ``CFG``
     - ``sdf_pkg::cfg_t``
   * - ``access_req_t``, ``access_rsp_t``
     - ``sdf_pkg::mem_req_t`` and ``sdf_pkg::mem_rsp_t``, host and engine
       ports
   * - ``lut_req_t``, ``lut_rsp_t``
     - ``sdf_pkg::lut_rd_req_t`` and ``sdf_pkg::lut_rd_rsp_t``, actuator
       reads

.. list-table:: Ports of ``sdf_coef_bank``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset
   * - ``host_req``, ``host_rsp``
     - in, out
     - ``access_req_t`` and ``access_rsp_t``, coefficient window
   * - ``swap``, ``rollback``
     - in
     - Single-clock commands
   * - ``engine_own``
     - in
     - The adaptation engine owns the shadow bank
   * - ``engine_req``, ``engine_rsp``
     - in, out
     - ``access_req_t`` and ``access_rsp_t``, shadow writes of the LUT
       builder
   * - ``lut_req``, ``lut_rsp``
     - in, out
     - ``lut_req_t`` and ``lut_rsp_t``, actuator reads
   * - ``busy``
     - out
     - A swap or rollback is pending
   * - ``active_bank``
     - out
     - Index of the active bank
   * - ``bypass``
     - out
     - The actuator passes ``x`` unchanged
   * - ``rollback_valid``
     - out
     - A rollback state is saved
   * - ``rollback_bypass``
     - out
     - The saved rollback state is bypass
   * - ``swap_done``
     - out
     - Single-clock event, a swap or rollback took effect

.. list-table:: Ports of ``sdf_power_protect``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset
   * - ``clear``
     - in
     - Branch soft reset
   * - ``u``
     - in
     - Actuator output
   * - ``cfg``
     - in
     - ``sdf_pkg::protect_cfg_t``: ``window_log2``, ``mean_limit``,
       ``peak_limit``, ``ramp_len``
   * - ``trip_clear``
     - in
     - Single-clock command that clears a trip
   * - ``dac``
     - out
     - Registered DAC samples
   * - ``trip``
     - out
     - Single-clock event, the branch tripped
   * - ``tripped``
     - out
     - The branch is tripped
   * - ``mean_power``, ``peak_power``
     - out
     - Results of the last window

Verification
------------

The unit tests in ``dv/tests/dpd`` drive the actuator, the bank and the
monitor together through a small wrapper and compare every output after
every clock edge with a Python model written from this document. The
wrapper can hold the bank out of reset, so that the actuator can be reset
while a table is active.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - What it drives
   * - ``random_luts_and_lags``
     - Random LUTs in both banks, lags changed every 120 clocks, four input
       levels, saturation
   * - ``rollback_to_bypass``
     - First swap out of bypass, then a rollback, output compared with
       ``x``
   * - ``restart_on_table``
     - ``rst_n`` and ``clear`` of the actuator and monitor alone while a
       table is active, with lags of 3
   * - ``host_map``
     - Read-back, sign extension, refused addresses, engine ownership and
       the engine port, a rollback without a copy
   * - ``swap_atomicity``
     - 16 swaps and rollbacks back to back, each output matched to exactly
       one bank
   * - ``write_after_swap_request``
     - A shadow write in the clock after a swap request, then a rollback
       read back through the active window
   * - ``random_traffic``
     - Random host and engine accesses, refused ones included, against 40
       random swaps and rollbacks, some requested together
   * - ``reset_during_swap``
     - ``rst_n`` at every clock of all four kinds of swap, an access in the
       first clock after
   * - ``clear_during_swap``
     - ``clear`` at every clock of all four kinds of swap, an access in the
       first clock after
   * - ``write_forwarding``
     - A host write and an engine write to one entry at consecutive edges, in
       both orders, every replica compared after each pair
   * - ``read_forwarding``
     - A host read and an engine write to one entry accepted at one edge,
       and the read accepted one edge after the write
   * - ``write_before_reset``
     - ``rst_n`` asserted in the first clock after the edge that accepts a
       write with bank 1 as the shadow, and in the second clock with bank 0
       as the shadow, every replica compared and the entry read back
   * - ``ownership_while_waiting``
     - ``engine_own`` rising while a host write and an engine write wait on
       a swap
   * - ``windows``
     - Window lengths 2 to 128 samples and the clamped ones
   * - ``peak_trip_ramp``
     - Peak trips with ramp lengths 0, 1, 2, 37 and 200, and ``trip_clear``
   * - ``mean_trip``
     - Mean trip on a rising level, a refused ``trip_clear`` and an accepted
       one
   * - ``retrip_with_clear``
     - ``trip_clear`` while every pair is over the peak limit, which is
       refused and leaves the gain at zero
   * - ``ramp_len_after_ramp``
     - ``ramp_len`` raised from 64 to 1000 after the ramp ended, and changed
       to 4, 65535 and 0 during a ramp of 1000
   * - ``clear_while_over_limit``
     - Refused ``trip_clear`` during and after a ramp on the peak limit, and
       at several points of the window on the mean limit
   * - ``clear_after_cause_gone``
     - Accepted ``trip_clear`` during and after a ramp, unity at once
   * - ``clear_and_reset``
     - ``clear`` and ``rst_n`` during a ramp
   * - ``clear_around_trip``
     - A one-clock ``clear`` at each clock from 2 before to 11 after a peak
       reaches the monitor

Run them from the repository root with ``make test TEST_ARGS=dv/tests/dpd``
or with ``PYTHONPATH=dv python3 -m pytest -q dv/tests/dpd``.
