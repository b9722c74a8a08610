DPD and PA protection
=====================

Each branch linearizes its power amplifier with a LUT-based generalized memory
polynomial and then guards it with a power monitor. The output ``x`` of the
second CFR stage enters the DPD actuator (``sdf_dpd_actuator``), which reads
its gains from the coefficient bank of the branch (``sdf_coef_bank``). The
actuator output ``u`` passes through the power monitor and PA protection
(``sdf_power_protect``), whose registered output goes to the DAC.

Samples arrive two per clock. The pair presented at edge ``t`` holds samples
``n = 2t`` (element 0) and ``n = 2t + 1``. ``>>`` is an arithmetic shift
(floor), and every quantity is an integer.

Ports
-----

.. list-table:: Ports of ``sdf_dpd_actuator``
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset
   * - ``clear``
     - in
     - Branch soft reset
   * - ``x``, ``u``
     - in, out
     - ``iq2_t``, two input and two output samples
   * - ``term_cfg``
     - in
     - Memory and envelope lag of each of the 12 terms
   * - ``lut_req``, ``lut_rsp``
     - out, in
     - ``lut_rd_req_t``, one index per sample and term, and
       ``lut_rd_rsp_t``, entries, bypass and bank, two clocks later
   * - ``saturation``
     - out
     - One-clock event, an output part was clamped

.. list-table:: Ports of ``sdf_coef_bank``
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset
   * - ``host_req``, ``host_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``, the coefficient window
   * - ``engine_req``, ``engine_rsp``
     - in, out
     - ``mem_req_t``, ``mem_rsp_t``, shadow writes of the LUT builder
   * - ``engine_own``
     - in
     - The adaptation engine owns the shadow bank
   * - ``swap``, ``rollback``
     - in
     - One-clock commands
   * - ``lut_req``, ``lut_rsp``
     - in, out
     - Actuator reads
   * - ``busy``
     - out
     - A swap or rollback is pending
   * - ``active_bank``, ``bypass``
     - out
     - Index of the active bank, and the actuator passes ``x`` unchanged
   * - ``rollback_valid``, ``rollback_bypass``
     - out
     - A rollback state is saved, and it is bypass
   * - ``swap_done``
     - out
     - One-clock event, a swap or rollback took effect

.. list-table:: Ports of ``sdf_power_protect``
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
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
     - ``protect_cfg_t``: ``window_log2``, ``mean_limit``, ``peak_limit``,
       ``ramp_len``
   * - ``trip_clear``
     - in
     - One-clock command that clears a trip
   * - ``dac``
     - out
     - Registered DAC samples
   * - ``trip``, ``tripped``
     - out
     - One-clock trip event, and the branch is tripped
   * - ``mean_power``, ``peak_power``
     - out
     - Results of the last window

DPD actuator
------------

For each sample the actuator computes

.. code-block:: text

   u(n) = sum over j = 0..11 of  x(n - m_j) * G_j(|x(n - l_j)|)

where ``m_j`` and ``l_j`` are the memory and envelope lags of term ``j``
(``term_cfg[j].mem_lag`` and ``env_lag``, 0 to 3 samples) and ``G_j`` is the
interpolated gain of LUT ``j``. All twelve reads of both samples of a clock
come from one bank in the same clock.

The amplitude is the exact integer square root
``a = floor(sqrt(I*I + Q*Q))``, clamped to ``ac = min(a, 32767)``, with
``index = ac >> 9`` (0 to 63) and ``f = ac & 511``. Entry ``i`` therefore
holds the gain at ``i / 64`` of full scale, and entry 63 is its own upper
neighbour. An entry is a complex gain with 18-bit I and Q parts in Q2.16
(65536 is unity). With ``E0`` and ``E1`` the entries at ``index`` and
``index + 1``, each part of the gain and of the output is

.. code-block:: text

   G   = (E0 * 512 + 256 + (E1 - E0) * f) >> 9
   P_i = x_i * G_i - x_q * G_q
   P_q = x_i * G_q + x_q * G_i
   u   = clamp((sum over terms of P + 32768) >> 16, -32768, 32767)

The sums are exact. ``saturation`` is high in the clock in which ``u`` shows
a clamped part. An identity table has ``(65536, 0)`` in every entry of term
0, zeros elsewhere and both lags of term 0 at 0.

After reset, and after a rollback to the bypass state, the bank reports
bypass and the actuator outputs ``u = x`` exactly, with the same latency
and no saturation. The bypass flag travels with the LUT response, so the
change happens between two clocks.

The latency of the actuator is 22 clocks, independent of every register.
The pair presented at edge ``t`` appears on ``u`` after edge ``t + 21``. It
takes its lags from ``term_cfg`` at edge ``t + 11`` and is computed with the
bank state present after edge ``t + 11``. The bank answers a
``lut_rd_req_t`` after two clocks, with entry ``[s][j][0]`` at
``index[s][j]`` of LUT ``j`` and ``[s][j][1]`` its upper neighbour, from the
bank named in the response.

While ``clear`` is high the actuator takes zeros and discards every sample
in flight. The output after edge ``t + 21`` is zero if ``clear`` was high
or ``rst_n`` low at any edge from ``t`` to ``t + 21``, and the first samples
after that see a history of zeros.

Coefficient bank
----------------

The bank holds two LUT banks of 12 LUTs by 64 entries by 36 bits. The
active bank feeds the actuator, and you write the shadow. Neither bank is
reset, and after every reset bank 0 is active and bank 1 is the shadow.
Every write rewrites a whole entry in every replica, so an entry that was
never written can change its other parts when one part is written. Load
every term of a table before you swap it in.

Both banks are stored in register-file RAMs behind ``sdf_ram_1r1w``, one
replica for each reader. Each replica holds both banks, with the bank number
as the top address bit, and every shadow write reaches all of them at the
same edge.

.. list-table:: Bank storage of one branch
   :header-rows: 1
   :widths: 34 22 22 22

   * - RAM
     - Size
     - Serves
     - ASAP7 macros
   * - Lower and upper point RAMs, one per term and sample (48)
     - 128 by 36
     - The actuator
     - 48 ``fakeregfile_128x64``
   * - Write replica
     - 128 by 432
     - Shadow writes
     - 7 ``fakeregfile_128x64``
   * - Read replica
     - 128 by 432
     - Host reads and the copy into the rollback copy
     - 7 ``fakeregfile_128x64``
   * - Rollback copy (2)
     - 64 by 216
     - The restore in a rollback
     - 2 ``fakeram7_64x256``

The bank registers every index of ``lut_req``, with ``active_bank`` and
``bypass``, at the edge after the actuator presents it, so no port drives a
macro pin directly, and reads the point RAMs at the next edge with that
registered bank. Every read of a clock therefore comes from one bank. The
upper point RAM holds entry ``e + 1`` at word ``e``, and index 63 reads word
62, so entry 63 is its own neighbour. Only the shadow half of a RAM is
written, so a lookup never reads a word that is written at the same edge.

The macros have a write mask that ``sdf_ram_1r1w`` does not bring out. A
write of one part accepted at edge ``a`` is therefore registered at ``a``,
reads the whole word from the write replica at ``a + 1``, and writes the
merged word to every replica at ``a + 2``. A second write or a host read
that meets the merged word in flight is forwarded from it.

Access window
~~~~~~~~~~~~~

You reach the bank through a window of 4,096 words.

.. list-table:: Coefficient bank window
   :header-rows: 1
   :widths: 20 80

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

A write takes bits 17:0 of the data, and a read returns the 18-bit value
sign-extended. These accesses complete with ``error``, change nothing and
read zero: a nonzero bit in 15:12, a term from 12 to 15, a write to the
active bank, and a shadow write while ``engine_own`` is high.

The request holds ``valid`` until ``ready``, which is never in the first
clock of ``valid``. The response lasts one clock.

.. list-table:: Access timing
   :header-rows: 1
   :widths: 30 70

   * - Access
     - ``ready`` after the edge that accepts it
   * - Refused access
     - The same edge, even while a swap is pending
   * - Write
     - The same edge, and the RAMs take the write two edges later
   * - Read
     - Two edges later, with the contents just after the accepting edge,
       including a write accepted at that edge

An access other than a refused one is accepted only at an edge where
``busy`` is low and neither ``swap`` nor ``rollback`` is sampled, so it
waits through a swap and a command in the same clock goes first. A shadow
write that waits through a swap lands in the new shadow. Every refusal
check is made again at every edge while a request waits, so a host write
that waits while ``engine_own`` rises is refused at that edge.

The engine port writes the shadow with the same map and timing, but only
while ``engine_own`` is high. An engine read, an engine write to the active
bank or to an unmapped address, and an engine write while ``engine_own`` is
low complete with ``error``. Host and engine writes are never accepted at
one edge.

Swap and rollback
~~~~~~~~~~~~~~~~~

``swap`` and ``rollback`` are one-clock commands that the register file
never sends while ``busy`` is high. If both arrive in one clock, the
rollback is taken when ``rollback_valid`` is high and the swap otherwise. A
rollback while ``rollback_valid`` is low does nothing.

Every swap and rollback flips the active bank exactly 65 clocks after its
request. With the command sampled at edge ``k``:

* ``busy`` is high after edges ``k`` to ``k + 64``.
* After edge ``k + 65`` the active bank, ``bypass`` and the rollback flags
  show the new state, ``busy`` is low and ``swap_done`` is high for one
  clock.
* Every pair presented to the actuator at edge ``k + 54`` or later uses the
  new state, and every earlier pair the old one.
* A waiting access is accepted at edge ``k + 66`` at the earliest.

.. list-table:: Kinds of swap
   :header-rows: 1
   :widths: 30 36 34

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

A swap makes the old active bank the shadow. A rollback to a table installs
the saved table and keeps it in the rollback copy, so you can roll back
again. The first swap after reset records bypass as the rollback state, so
the rollback copy never holds a bank that was never written. The copy reads
entry ``e`` of all terms from the read replica at edge ``k + 1 + e`` and
writes it at ``k + 2 + e``, and the restore moves entry ``e`` the same way
into every replica, so both end at the flip. The first actuator read of the
new bank is at edge ``k + 67``.

Reset
~~~~~

The branch soft reset does not reach the bank. ``rst_n`` resets the bank
control but not the RAMs. A reset in any clock of a swap drops it and
leaves bank 0 active, ``bypass`` high and both rollback flags low. Bank 1 is
then the shadow and can hold the old table, the new one or a partly
restored one, so you must reload it before the first swap after a reset. A
write accepted at edge ``a`` is lost in every replica if ``rst_n`` falls
before edge ``a + 2``. An access presented in the first clock after reset
is accepted at once.

Power monitor and PA protection
-------------------------------

The monitor measures ``p = I*I + Q*Q`` of each sample of ``u`` over windows
of ``2^W`` samples, with ``W`` the value of ``cfg.window_log2`` clamped to
1 to 24, and shows at the end of each window

.. code-block:: text

   mean_power = floor(sum of p over the window / 2^W)
   peak_power = largest p in the window

Both hold until the next window ends and read zero after reset and
``clear``. A pair presented at edge ``t`` is measured if ``clear`` is low
and ``rst_n`` high at every edge from ``t`` to ``t + 4``. The first measured
pair after a reset or ``clear`` starts a window, and the results of a window
whose last pair was presented at edge ``t`` appear after edge ``t + 5``.
``W`` and ``cfg.mean_limit`` of a window whose first pair is presented at
edge ``t`` are sampled at edge ``t + 4``, and a pair presented at edge ``t``
is compared with ``cfg.peak_limit`` sampled at edge ``t + 3``.

Trip
~~~~

A measured pair presented at edge ``t`` is over the limit if the power of
one of its samples exceeds ``cfg.peak_limit``, or if the sum of ``p`` over
the current window up to this pair exceeds ``cfg.mean_limit * 2^W``. The
mean therefore trips as soon as it is certain to exceed the limit. A limit
of zero disables its check. A pair over the limit trips an untripped branch
at edge ``t + 5``. ``trip`` is then high for one clock, ``tripped`` rises
and the gain ramp starts with the earlier sample of that pair. Only the
branch of the monitor is affected.

``trip_clear`` at edge ``e`` clears ``tripped`` if the cause has gone. It is
refused while the pair presented at edge ``e - 5`` is over the limit or the
last finished window exceeded ``cfg.mean_limit * 2^W``. A refused clear
keeps the branch tripped, sets the gain to zero from the pair at
``e - 5``, and raises ``trip`` for one clock, so refused clears count with
the trips.

Gain ramp
~~~~~~~~~

The gain of the pair presented at edge ``t`` is set by the state after edge
``t + 5`` and is unity (65536) while the branch is not tripped. The ramp
takes its length ``L`` and step ``s = floor(65536 / L)`` at the trip. Ramp
sample ``r``, counted from the earlier sample of the offending pair, has the
gain

.. code-block:: text

   g(r) = 65536 - (r + 1) * s     if r + 1 < L
   g(r) = 0                       otherwise
   dac  = (u * g + 32768) >> 16

A ramp length of 0 or 1 cuts the output at once. The gain never rises while
tripped, and an accepted ``trip_clear`` at edge ``e`` restores unity for the
pairs from edge ``e - 5``. The step comes from a serial divider that reruns
every 17 clocks, so a new ``cfg.ramp_len`` applies to trips at least 34
clocks after its change or after reset, and a trip earlier than that after
reset cuts the output at once.

Output and latency
~~~~~~~~~~~~~~~~~~

The pair presented at edge ``t`` leaves on ``dac`` after edge ``t + 8``, a
latency of 9 clocks, and is zero if ``clear`` was high or ``rst_n`` low at
any edge from ``t`` to ``t + 8``. ``clear`` also returns the window, the
results, ``tripped`` and the ramp to reset. From the actuator input to the
DAC the path takes 31 clocks in every configuration.

Verification
------------

The unit tests in ``dv/tests/dpd`` drive the actuator, the bank and the
monitor together and compare every output after every edge with the
reference model. They cover random LUTs and lags, bypass and rollback,
swaps back to back, shadow writes next to swap requests, random host and
engine traffic against random swaps, ``rst_n`` and ``clear`` at every clock
of every kind of swap, write and read forwarding, ownership rising while
writes wait, window lengths, peak and mean trips with every ramp length,
refused and accepted clears, and ``clear`` around a trip. Run them with
``make test TEST_ARGS=dv/tests/dpd``.
