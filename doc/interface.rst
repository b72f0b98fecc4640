Seine-GNSS interface specification
==================================

Seine-GNSS takes two complex 4-bit sample streams, L1/E1 and L5/E5a, and
correlates them in 60 channels. This note specifies what is seen at the ports
of ``sgn_top`` and at its registers, with the arithmetic exact enough that a
reference model can predict every correlator record bit for bit. Names of
types and widths refer to ``rtl/pkg/sgn_pkg.sv``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - processing clock, 368.28 MHz nominal
   * - ``i_rst_n``
     - in
     - 1
     - processing-domain reset, synchronous to ``i_clk``, active low
   * - ``i_fe_clk``
     - in
     - 1
     - sample clock, 61.38 MHz nominal, source-synchronous with the data
   * - ``i_fe_rst_n``
     - in
     - 1
     - sample-domain reset, synchronous to ``i_fe_clk``, active low
   * - ``i_fe_l1_i``, ``i_fe_l1_q``
     - in
     - 4
     - L1/E1 in-phase and quadrature sample, two's complement
   * - ``i_fe_l5_i``, ``i_fe_l5_q``
     - in
     - 4
     - L5/E5a in-phase and quadrature sample, two's complement
   * - ``i_s_aw*``, ``i_s_w*``, ``o_s_b*``, ``i_s_ar*``, ``o_s_r*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awaddr``, ``awprot``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``,
       ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``,
       ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``o_m_aw*``, ``o_m_w*``, ``i_m_b*``
     - 
     - 
     - write-only AXI4 master, 40-bit address, 64-bit data, 4-bit ID
       (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``,
       ``bvalid``, ``bready``)
   * - ``o_irq``
     - out
     - 1
     - level interrupt, the OR of enabled interrupt status bits

Both AXI ports are in the processing clock domain. A port name is the prefix
followed by the AXI signal name, so the slave write address is
``i_s_awaddr`` and the master write data is ``o_m_wdata``.

Clocks and resets
-----------------

The processing clock must be at least six times the sample clock. The two
clocks are treated as asynchronous. Both resets are synchronous and active low,
and a reset of one cycle of its own clock is enough. At power-up
both resets must be asserted with both clocks running, and ``i_fe_rst_n`` must
be asserted at least three sample-clock cycles before ``i_rst_n`` is released.
The read side takes its reset state from the acknowledge, which is defined only
once the sample-side reset has crossed to it.

The sample FIFO between the domains has a reset handshake. A reset of either
domain requests a reset of the other side through a stretched, synchronized
request, so the FIFO is emptied on both sides and no entry is ever read twice.
The read side treats the FIFO as empty until the sample side has acknowledged
the request and left reset.

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - ``i_fe_rst_n`` low alone
     - Sample flow stops and the FIFO is emptied. Channels, registers, the
       sample index and the DMA keep their state. The first entry written
       after the reset carries the restart bit, which makes a gap of unknown
       length (time-lost, cause ``TL_RESTART``).
   * - ``i_rst_n`` low alone
     - Every channel returns to idle, every queue is emptied, the DMA is
       disabled, every register returns to its reset value and the sample
       index restarts at zero with the next sample. The sample side is held in
       reset through the handshake, so the FIFO is emptied too. The restart
       bit of the first entry after a processing reset is ignored.
   * - AXI4-Lite access during ``i_rst_n`` low
     - From the first clock edge that samples ``i_rst_n`` low, ``awready``,
       ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low. The master
       must keep its valid signals low while ``i_rst_n`` is low.
   * - AXI4 master during ``i_rst_n`` low
     - ``awvalid`` and ``wvalid`` are low and ``bready`` is low. Responses
       to bursts issued before the reset are not awaited.

The AXI4-Lite ready outputs come straight from flops, so no path runs from
``i_rst_n`` to an output pin. They are still low in the first cycle after
``i_rst_n`` rises and high from the second. An access presented in the first
cycle after reset is therefore accepted one cycle later, and then completes
normally.

Sample interface
----------------

Every rising edge of ``i_fe_clk`` outside reset carries one sample of each
band on the four buses. A sample is a 4-bit two's complement value from -8 to
7. A component at -8 or 7 is saturated.

The sample domain registers the buses and writes one entry per clock into a
16-entry FIFO. When the FIFO is full the sample is dropped, and an 8-bit
saturating drop count rides on the next entry written. A count that reaches
255 means the length of the gap is unknown (time-lost, cause
``TL_SATURATED``).

The sample index is a 48-bit count of sample periods kept in the processing
domain. The first entry read after a processing reset has index 0. Every entry
advances it by one plus its drop count. Drops, discards and stalls are
therefore all visible as gaps in the index of consecutive processed samples.

Conditioning
------------

The conditioner works on each band separately, in the order of arrival, and
keeps up with one entry per processing cycle.

Blanking
~~~~~~~~

A sample is saturated when its I or Q component is saturated. With blanking
enabled for the band, a sample is blanked when it lies inside a run of at least
R consecutive saturated arrived samples, or within the H arrived samples that
follow the end of such a run (R from 1 to 16, H from 0 to 255). The whole run is
blanked, including its first sample, so the conditioner delays its output by 16
arrived samples: an arrived sample leaves the conditioner when the sixteenth
sample after it arrives. Gaps do not break a run. A blanked sample leaves with
I and Q set to zero and its blank flag set.

DC removal
~~~~~~~~~~

Each component c of each band has a mean ``m`` with 16 fraction bits (signed,
``4 + 16`` bits, reset 0). For a sample x leaving the delay line that is not
blanked, with DC removal enabled for the band and shift k (1 to 15):

::

   y     = x - ((m + 2**15) >>> 16)          output, -15..15
   m_new = m + (((x << 16) - m) >>> k)       arithmetic shifts, floor

A blanked sample leaves ``m`` unchanged and outputs zero. With DC removal
disabled, ``y = x`` and ``m`` holds.

A write of ``DC_CTRL`` applies from the next sample that leaves the delay
line, and a write of ``BLANK_CTRL`` from the next sample that arrives.
Blanking already decided for samples in the delay line stands.

AGC statistics
~~~~~~~~~~~~~~

Statistics are taken per band over windows of 2^W arrived samples (W from 4 to
24), on the raw samples entering the conditioner. For each sample the
magnitudes of I and Q each increment one of four bins (``|v| <= 1``, ``2..3``,
``4..5``, ``6..8``). The window also counts saturated samples, blanked samples
(from the blanking decision) and sums ``I*I + Q*Q``. When a window closes the
counts move to the host-visible bank in one cycle, ``AGC_SEQ`` increments and
the ``AGC`` interrupt status bit is set. The counts are taken as samples leave
the delay line, where the blanking decision is final, so a window closes when
its last sample leaves the conditioner. A change of ``AGC_CTRL`` restarts the
current window.

Sample index, blocks and gaps
-----------------------------

Conditioned samples are written into blocks of 64 arrived samples in a buffer of
three blocks. A block is never closed early. Each block carries its start index
(the index of offset 0), at most one gap marker, a time-lost bit and the offset
of the measurement epoch sample when it lies inside the block.

* A gap marker sits on the first sample after a gap and holds its block offset,
  the number of sample periods the index advances over the gap (``idx_cnt``)
  and the number the channels advance (``cnt``, equal to ``idx_cnt`` unless
  the block is time-lost, when it is 0). The index of a sample at offset ``j``
  is ``start + j``, plus ``idx_cnt`` when ``j`` is at or after the marker
  offset.
* A gap arises from a FIFO drop count, a restart, an input stall or a discard
  by the sequencer.
* A second gap inside the same block merges into the first. The samples written
  since the first marker are discarded and counted into the gap, so the block
  write offset returns to the marker offset.
* The block sequencer keeps the merged count at full width. The sample index
  always advances by the full count. When the count exceeds 255, or any
  contributing gap is time-lost, the block is marked time-lost (cause
  ``TL_OVERRANGE`` for an oversized count) and its marker count reads 0.
* When a sample is ready to be written and no block buffer is free, it is
  discarded and becomes a gap.
* After any gap the sequencer keeps discarding arriving samples, counted into
  the gap, while a complete block is waiting whose processing has not begun.
  A gap of FIFO drops alone discards nothing, because no complete block waits,
  and at exactly six cycles a sample the lag it leaves is not made up.
* When no FIFO entry has been read for ``STALL_LIMIT`` processing cycles, the
  input is stalled. The watchdog starts with the first FIFO entry read after a
  processing reset. The sequencer raises an ``EV_STALL`` event and the
  ``STALL`` interrupt status, and the next sample that arrives carries a
  time-lost gap (cause ``TL_STALL``). The event carries the index that the
  next sample written by the sequencer will have. The conditioner still holds
  the last 16 arrived samples, which are written after the event, so once 16
  samples have arrived since the last reset the event index is exactly 16
  below the index of the time-lost marker sample.

Each new gap raises an ``EV_GAP`` event record with the index of the marker
sample and the full count. A time-lost gap raises an ``EV_TIME_LOST`` event
record instead, with its cause. A merge raises the event again with the new
marker sample index and the full merged count (the gap start, index minus
count, is unchanged), and a time-lost merge reports the cause of the gap just
merged. Wherever several time-lost causes fall into one gap, the newest one
names it, in the order the sequencer learns of them, so a restart bit on the
first entry after a stall names the gap ``TL_RESTART``. ``STATUS.TIME_LOST``
is sticky.

``EV_GAP``, ``EV_TIME_LOST`` and ``EV_STALL`` wait in order in the block
sequencer's four-entry event queue until the record writer takes them. An
event that finds the queue full is lost and counted in ``EVENT_DROP`` bits
7:0, and ``STATUS.EVENT_DROP`` is set. A stall pulse that meets a gap event in
the same cycle is queued after it, in the first cycle without a gap event.

A word that arrives in the same cycle as the stall pulse is counted before the
stall, so the ``EV_STALL`` index follows it.

Under time-lost the index still advances by the recorded count (255 for a
saturated drop count, 0 for a restart or a stall, the full merged count when
it is over range), but the true length of the gap is unknown or too long, so
channels make no advance over it. A time-lost dump carries ``time_lost`` and
not ``gap``.

Engines and slots
-----------------

Ten engines run in lock step. Engine e serves channels ``6e`` to ``6e+5``.
A block is processed in six slots of 64 cycles, and in slot k every engine
serves its channel k. A channel's context is read ahead during the previous
slot and written back after its last sample, so slots follow back to back. The
engines begin a block only when it is complete, so processing trails the
arriving samples by about one block.

Commands reach a channel at its read-ahead. A command written to the command
RAM before the read-ahead of the slot that processes a block applies to that
block. The host cannot observe the read-ahead cycle, so the channel commands
are defined by sample indices and epoch counts, and a host that keeps the
margins below sees results that do not depend on timing:

* an arm whose target lies at least 2,048 sample periods after the index read
  from ``SAMPLE_INDEX`` before the command was issued;
* a rate update or code offset tagged for an epoch that starts at least 2,048
  sample periods after that index.

Channel arithmetic
------------------

The state of a running channel is defined per sample period. Quantities in
``2^-32`` units wrap modulo ``2^32``.

Phases
~~~~~~

* Carrier: a 64-bit two's complement accumulator ``{carr_cyc, carr_phase}``.
  Every sample period adds the sign-extended carrier rate.
* Code: the prompt code phase ``{epoch, chip, code_frac}``, where chip runs
  from 0 to ``len - 1`` and ``code_frac`` is in ``2^-32`` chip. Every sample
  period adds the effective code rate to ``code_frac``; a carry advances
  ``chip``, and ``chip`` passing ``len - 1`` returns to 0 and increments
  ``epoch`` (16 bits, wrapping). The step from one sample to the next never
  exceeds one chip because the code rate is at most ``CODE_RATE_MAX`` (0.17
  chip per sample).
* The effective code rate is the code rate plus the code-rate offset when the
  one-epoch offset is active in the current epoch.

For sample n the values used are those before its own period is added. With
index n at phase ``P(n)``, ``P(n+1) = P(n) + rate(n)``.

The full prompt phase in ``2^-32`` chip is ``F = (epoch * len + chip) * 2^32 +
code_frac`` taken over the unbounded epoch count since the start.

Code and taps
~~~~~~~~~~~~~

Chips are bits. Bit 0 maps to replica +1 and bit 1 to -1.

* LFSR codes: two Fibonacci LFSRs of ``stages`` = ``stages_m1 + 1`` stages.
  The output is stage ``stages - 1``. One step computes the feedback as the XOR
  of ``state & taps`` and shifts it in at stage 0 (``state = {state, fb}``
  over the stage count). Chip i of the period is the XOR of both outputs,
  with both registers loaded with ``init`` at chip 0 and stepped once per
  chip. A register with ``reload_en`` set is loaded with ``init`` again at chip
  ``reload_idx``, before that chip's output is taken. A register with zero
  taps and zero init contributes 0.
* Memory codes: chip i is bit ``(i mod 64)`` of code RAM word ``mem_base + i /
  64``. The host stores the first 64 chips again after the last chip (at chip
  positions ``len`` to ``len + 63``), because an engine reads two consecutive
  words per slot and continues across the end of the code without a second
  fetch.
* Secondary code: the chip of period p (counted in epochs) is XORed with bit
  ``s`` of ``sec_code``, where s is the secondary index of that period. The
  secondary index advances by one at each epoch, modulo ``sec_len_m1 + 1``.
  With ``sec_len_m1 = 0`` and bit 0 clear the secondary code has no effect.
* BOC(1,1): with ``boc`` set, the replica of a tap is also inverted when bit 31
  of the tap's phase fraction is set (second half of the chip).
* Every code must be at least 64 chips long (memory codes 128), so that at
  ``CODE_RATE_MAX`` a code period lasts longer than a block and the longest
  exact gap.

The six taps are placed around the prompt phase F in units of 1/256 chip,
with ``h = half_narrow`` and ``H = half_wide`` (``h <= H <= 256``):

.. list-table::
   :header-rows: 1

   * - tap
     - phase
   * - VE
     - ``F + H * 2^24``
   * - E
     - ``F + h * 2^24``
   * - P
     - ``F``
   * - L
     - ``F - h * 2^24``
   * - VL
     - ``F - H * 2^24``

A tap at phase ``T`` uses the code chip ``floor(T / 2^32)`` counted across
periods, with the secondary bit of the period that chip lies in and the BOC
sign from bit 31 of ``T``. After a start, a tap whose chip lies before chip 0
of the start epoch has replica 0.

The noise tap N uses the prompt replica multiplied by a noise sequence. The
noise sequence is a 15-stage LFSR, all ones at the start chip, with output
stage 14 and feedback ``stage14 ^ stage13`` shifted in at stage 0, stepped once
per chip of the prompt, across epochs and gaps. The noise bit of the prompt
chip g chips after the start chip is the output after g steps. A noise bit of
1 inverts the replica, as a chip bit of 1 does.

Carrier wipe-off and accumulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier index is ``p = carr_phase[31:28]``. The table holds

::

   COS[p] = round(7 * cos(2*pi*(2p+1)/32))
   SIN[p] = round(7 * sin(2*pi*(2p+1)/32))

For a conditioned sample ``(si, sq)`` of the channel's band:

::

   wi = si * COS[p] + sq * SIN[p]
   wq = sq * COS[p] - si * SIN[p]

Each tap adds ``r * wi`` and ``r * wq`` (r in {-1, 0, +1}) to its pair of
``ACC_W``-bit accumulators, which wrap. They cannot overflow in a 4 ms epoch at
full-scale input. A blanked sample adds zero and counts one flagged sample.

Dumps
~~~~~

The dump sample of epoch k+1 is the first sample whose prompt phase has
crossed into epoch k+1. At that sample the channel sends a dump of epoch k
(its accumulators, the dump sample index, the flagged-sample count and the
flags), and the accumulators and the flagged count restart with that sample
included. Dumps may fall at any offset of a slot.

Rate updates and code offsets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel's epoch at a read-ahead is the epoch of its last processed
sample. A rate update or code offset written before an ASSIGN, ARM or STOP
of the channel is discarded, and one written after it is kept, whenever the
read-ahead falls. The first epoch after a start runs at the arm's rates, so an
update must not be tagged for it.

A rate update carries carrier and code rates and an epoch tag t. It takes
effect at the dump sample of epoch t: the advance from that sample on uses the
new rates. If epoch t has already begun when the update is seen at the
read-ahead (that is, the channel's epoch is ahead of t, modulo 2^16, by less
than 2^15), it takes effect at the next dump sample and that dump carries the
``late`` flag. A channel holds one pending update, and a later update replaces
an earlier one that has not taken effect.

A code offset carries a code-rate offset and an epoch tag t. It is active from
the dump sample of epoch t up to the dump sample of epoch t+1, and the dump of
epoch t carries the ``slewed`` flag. An offset seen late becomes active at the
next dump sample and that epoch is treated as epoch t (``slewed``, and
``late`` on the dump that starts it). One offset is pending at a time and a
later one replaces it. A rate update and a code offset in the same epoch
both apply.

An offset with ``sec_set`` also gives the epoch in which it is active the
secondary index ``sec_idx``, and the epochs after it continue from there. A
tap on the other side of an epoch boundary from the prompt always uses the
prompt's index plus or minus one, so near the start and the end of that epoch
the taps within a chip of the boundary see the index next to the prompt's.
The dump of that epoch is ``slewed``, so the loop processor skips it.

Arm and start
~~~~~~~~~~~~~

An arm gives a 48.16 target sample index of a prompt epoch, the code period in
samples (24.16), the epoch count and secondary index of the epoch starting at
the target, the carrier and code rates, and a code-rate offset held for the
first epoch. At every read-ahead of an armed channel for a block with first
sample index ``S0``:

* if ``ceil(target) < S0``, the target advances by one period, the epoch count
  by one and the secondary index by one (one step per block);
* otherwise, if ``ceil(target)`` is the index of a sample of the block, the
  channel starts there;
* otherwise, if ``ceil(target)`` falls in the block's gap, the target advances
  by one period as above;
* otherwise it waits.

At the start sample s the carrier accumulator is zero, the prompt chip is 0 in
the arm's epoch, and the prompt fraction is ``((s * 2^16 - target) *
code_rate) >> 16``. The accumulators and flagged count start at zero. The
first dump carries the ``first`` flag. A code offset from the arm
(``code_ofs``, zero for none) is active in the first epoch and makes it
``slewed``.

Gaps
~~~~

Let I be the last sample before a marker sample M and c the marker count
(``M = I + c + 1``). The channel advances from I to M by ``(c + 1)`` times the
rates in force at I. If the prompt crosses into a new epoch between I and M,
the dump is at M, and updates or offsets due at that epoch take effect at M.
The c samples count as flagged in the epoch that contains I, and that epoch's
dump carries the ``gap`` flag. Under time-lost c is taken as 0 and the dump
of the epoch containing M carries ``time_lost``. A channel that starts at M
has not advanced over that gap, and the gap does not flag its first dump.

Measurement snapshot
~~~~~~~~~~~~~~~~~~~~

At the measurement epoch sample every engine captures, for each of its
channels, the prompt code phase (epoch, chip, fraction), the carrier
accumulator, both rates, the flagged-sample count and the tag, as ``snap_t``.
Every value is the one at that sample before its own period is added, so the
flagged count leaves out the sample itself and reads 0 when the sample is a
dump sample. ``running`` is set only for a channel that has started (an armed
channel still waiting reads 0), and ``code_rate`` leaves out the one-epoch
offset.

Measurement latch
~~~~~~~~~~~~~~~~~

The measurement latch keeps the common epoch. It arms the block sequencer with
one target index at a time, and the sequencer marks the first sample whose
index reaches it, so every channel snapshots at that one sample. A periodic
epoch is enabled by ``MEAS_CTRL.PERIODIC``. Its next index is loaded by
``MEAS_CMD.LOAD`` and advances by ``MEAS_PERIOD`` (values below 384 are taken
as 384) each time it is marked. ``MEAS_CMD.ONESHOT`` arms a single epoch at a
given index. While a one-shot is pending, the earlier of the one-shot index
and the next periodic index is armed (the one-shot when they are equal). A
mark consumes the one-shot when it reaches the one-shot index, and advances the
periodic index by one period when it reaches that index, so one set serves both
when they coincide and a one-shot never holds back the periodic epochs. The
host loads the periodic index before it sets ``PERIODIC``. A target whose
index has already passed is marked at the next sample that can be marked, and
the latched index then differs from the requested one, which the record flags
as moved. The same holds when the target falls in a gap.

The sequencer marks at most one sample per block, and the next target reaches
it by the fifth cycle after the marked sample is written. A target in the same
block as the previous mark therefore counts as passed. A target at one of the
four samples written after the previous mark may count as passed as well,
which happens only when those samples are written one per cycle, as they are
while the FIFO drains.

At the marked sample the sixty snapshots are written into one bank of the
double-buffered measurement RAM, with each channel's entry of the lock
monitor's register array copied in the cycle the first
snapshot of the set arrives. An entry whose tag differs from the snapshot's tag
is written as zero C/N0, C/N0 not valid and zero flags. Once the set is
complete the latch presents one measurement header record and one channel
record for every running channel in ascending channel order. A bank is held
from the mark of its epoch until the writer has taken the last record of its
set, so measurement records are never dropped on the way to the writer. If a
new epoch is marked while both banks are still held, its set is dropped and
``MEAS_OVERRUN`` is incremented. Every marked epoch increments the set number,
dropped ones included, and the first epoch marked after reset is set 1.

Channel commands
----------------

Commands come from three sources: the host (through the ``CMD`` register), the
recovery sequencer and the tracking loop processor. The command arbiter is the
only writer of the engine command RAMs.

.. list-table::
   :header-rows: 1

   * - command
     - sources
     - effect
   * - ASSIGN
     - host
     - writes the code configuration, stops the channel, increments the tag
   * - ARM
     - host, sequencer
     - writes the arm parameters, arms the channel, increments the tag
   * - RATE
     - host, loop processor
     - writes the pending rate update
   * - OFFSET
     - host, sequencer
     - writes the pending code offset
   * - STOP
     - host, sequencer
     - stops the channel, increments the tag
   * - LOOP
     - host
     - writes the loop settings of the channel in the loop processor; it is
       not an engine command and leaves the tag unchanged
   * - LOCK
     - host
     - writes the lock settings of the channel in the lock monitor and the
       sequencer, and with ``start`` raises a partner start; it is not an
       engine command and leaves the tag unchanged

Every change of tag reinitializes the channel at its next read-ahead. A
stopped channel makes no dumps and does not accumulate. A dump already made
carries the tag it was made under.

A sequencer or loop processor command carries the tag it belongs to, and it is
discarded when that tag differs from the channel's current tag. Host commands
are not tag-checked.

The arbiter accepts one command per cycle with fixed priority host,
sequencer, loop processor. A command that loses waits. An engine read at
read-ahead wins over a command RAM write to the same engine in the same cycle,
and the write goes the next cycle. The tag of a channel is readable in
``CH_STATE``.

Dump path
---------

Each engine has a two-entry dump FIFO. A round-robin collector moves one dump
per cycle into a 64-entry dump queue. When an engine's FIFO is full at a dump,
the dump is dropped, ``DUMP_LOST`` is incremented, an ``EV_DUMP_LOST`` event
is raised and the channel's next dump carries the ``dump_lost`` flag. Each
engine's ``EV_DUMP_LOST`` events wait in a two-entry queue in the collector,
which passes one event per cycle to the record writer, round robin over the
engines. A loss that finds its engine's queue full raises no event, is counted
in ``EVENT_DROP`` bits 15:8 and sets ``STATUS.EVENT_DROP``. ``DUMP_LOST``
counts it all the same. Events of dumps lost in one cycle come in any order.
The loop processor takes dumps from the queue, and the record writer writes
correlator records of the channels enabled in ``CORR_EN`` as the loop processor
passes them on. Dumps of other channels are not recorded.

Tracking loop processor
-----------------------

The loop processor (TLP) takes every dump from the dump queue in order, sums
dumps coherently, runs the discriminators and loop filters of the channel and
sends rate updates to the arbiter. It also passes the dumps of channels enabled
in ``CORR_EN`` to the record writer unchanged and in order, and it presents one
loop report per dump for the lock monitor. It takes at most 256 cycles per dump
sustained, so 60 dumps drain in 15,360 cycles. A dump of a channel enabled in
``CORR_EN`` is taken only when its record can be passed on, so a record writer
held off by the memory side holds the loops, and dumps are then lost as in
Dump path.

The arithmetic below is exact. ``>>>`` is an arithmetic shift right (rounding
toward minus infinity), products are exact, ``|x|`` of the most negative value
of a width is its magnitude one bit wider, and ``bitlen(m)`` is the number of
bits of the unsigned value m (0 for 0).

Loop settings and state
~~~~~~~~~~~~~~~~~~~~~~~

Each channel has loop settings written by the ``LOOP`` command
(``loop_cfg_t``): enable, pilot, edge valid, profile (0 to 7), coherent length
``coh_len`` (1 to 20 epochs) and edge epoch. Every profile is a set of loop
coefficients and thresholds (``loop_prof_t``) written by ``PROF_CMD``. A
coefficient K has a 16-bit unsigned mantissa and a 5-bit shift, and applied to
a signed error x it gives ``K(x) = (x * mant) >>> shift``.

The TLP records, from the command RAM writes of the arbiter, the band of each
channel's last ASSIGN and the carrier and code rates of its last ARM
(``carr_arm``, ``code_arm``, zero after reset). ``carr_arm`` is signed and
``code_arm`` unsigned, so ``carr_arm << 16`` is sign-extended to 56 bits and
``code_arm << 16`` zero-extended. The per-channel loop state is:

.. list-table::
   :header-rows: 1

   * - state
     - width
     - reinitialized to
   * - tag
     - 8
     - the dump's tag
   * - ``carr_w``, ``carr_a``, ``code_w``
     - 56, signed, 2^-48 cycle or chip per sample, wrapping
     - ``carr_arm << 16``, 0, 0
   * - mode
     - 2 (``loop_mode_e``: FLL 0, FLL-assisted PLL 1, PLL 2)
     - FLL
   * - ``fsm``, ``psm``
     - 16, unsigned, 2^-16 cycle
     - 16,384
   * - ``cnt``
     - 8, saturating
     - 0
   * - ``pos``, last epoch ``e_prev``
     - 5, 16
     - see below
   * - coherent sums of the six taps
     - 34 signed each
     - 0
   * - FLL sums ``fc``, ``fd`` and pair count
     - 36 signed, 5
     - 0
   * - previous prompt ``(pi, pq)`` and its valid bit
     - 15 signed each, 1
     - invalid
   * - interval valid ``ok``
     - 1
     - 0

A channel is reinitialized by its first dump after reset, by a dump whose tag
differs from the stored tag, and by the first dump after a ``LOOP`` command
that enables a loop that was not enabled. The dump is then processed as below
with the fresh state. The first dump after any other ``LOOP`` command realigns
the channel: ``pos`` is computed as at a reinitialization and ``ok`` is
cleared, and the filter state, mode, ``fsm``, ``psm``, ``cnt`` and the previous
prompt are kept, so a new edge or coherent length does not lose the frequency.

The lock monitor sends bit and secondary edges (channel, tag, epoch). The
loop processor holds the newest edge of each channel, and a ``LOOP`` command
to the channel discards a held edge. At the channel's next dump taken from
the queue the held edge is used up: if the dump's tag equals the edge's tag,
the settings get edge valid set and the edge epoch, and the channel is
realigned at that dump as after a ``LOOP`` command, otherwise the edge is
discarded.

Per dump
~~~~~~~~

For a dump of ended epoch e with flags f, let ``skip`` be any of ``late``,
``gap``, ``time_lost``, ``slewed`` and ``dump_lost``, and let
``cont = (e == e_prev + 1 mod 2^16)``. A dump of a channel whose loop is not
enabled updates only the tag, mode array and report, and sends no update. The
reinitialization and realignment rules apply to it all the same, so such a
channel reports FLL after a reinitialization and otherwise the mode it kept
when its loop was turned off.

1. The effective coherent length L is ``coh_len`` when edge valid is set and 1
   otherwise. At a reinitialization or realignment ``pos = d mod L``, where d
   is ``e - edge_epoch`` taken as a signed 16-bit value and the result lies in
   0 to L - 1, so the host must write an edge epoch within 32,767 epochs of
   the channel's epoch. After that ``pos = (pos + (e - e_prev mod 2^16)) mod
   L``. Then ``e_prev = e``.
2. If ``pos == 0`` the coherent sums, ``fc``, ``fd`` and the pair count are
   cleared and ``ok`` is set. ``ok`` is then cleared if ``skip`` is set, or if
   ``pos != 0`` and not ``cont``. The six accumulators are added to the
   coherent sums.
3. Let ``(qi, qq)`` be the dump's prompt shifted right by
   ``max(0, bitlen(max(|I|, |Q|)) - 14)``. If the previous prompt is valid,
   ``cont`` holds and ``skip`` is clear, then ``cross = pi * qq - pq * qi``
   and ``dot = pi * qi + pq * qq`` are negated together if ``dot < 0``, added
   to ``fc`` and ``fd``, and the pair count is incremented. The previous prompt
   becomes ``(qi, qq)``, valid when ``skip`` is clear.
4. If ``pos == L - 1`` and ``ok`` is set, the interval closes: the
   discriminators, the filters and the mode switch run, and a rate update is
   sent. An interval that closes with ``ok`` clear sends nothing.

Discriminators
~~~~~~~~~~~~~~

The CORDIC (below) gives ``atan2`` in 2^-16 cycle, magnitudes, and ratios in
2^-15. All three discriminators use the coherent sums of the interval.

* Phase error ``phi``: with prompt sums (PI, PQ), unless the channel is a
  pilot with edge valid set, (PI, PQ) are negated together when ``PI < 0``
  (Costas). ``phi = atan2(PQ, PI)``.
* Frequency error ``ferr = atan2(fc, fd)`` in 2^-16 cycle per epoch. With a
  pair count of 0 there is no frequency error, ``ferr`` is taken as 0 in the
  filters and in the report, and ``fsm`` is left unchanged.
* Code error ``D``: the early and late sums are shifted together by
  ``max(0, bitlen(max(|EI|, |EQ|, |LI|, |LQ|)) - 18)``, ``ME`` and ``ML`` are
  their CORDIC magnitudes (x = EI, y = EQ and x = LI, y = LQ), and
  ``D = ratio(ME - ML, ME + ML)`` (0 when ``ME + ML == 0``).

CORDIC
~~~~~~

Circular vectoring takes (x, y) shifted right together by
``max(0, bitlen(max(|x|, |y|)) - 18)``. If x < 0, (x, y) are negated and
``z = 2^17`` when the original y >= 0, else ``z = -2^17``, otherwise z = 0.
Then for i = 0 to 15, with ``d = +1`` when y >= 0 and ``-1`` otherwise, and
using the values before the step:

::

   x <- x + d * (y >>> i)
   y <- y - d * (x >>> i)
   z <- z + d * A[i],    A[i] = round(2^18 * atan(2^-i) / (2 * pi))

``atan2`` is bits 17:2 of z as a 16-bit two's complement value (2^-16 cycle),
and the magnitude is the final x (about 1.6468 times the true magnitude). For
x = y = 0 both are 0. Linear vectoring ``ratio(y, x)`` with x > 0 starts from
z = 0 and for i = 0 to 15 sets ``y <- y - d * (x >>> i)`` and
``z <- z + d * 2^(15 - i)``. The result is z, 17 bits signed.

Loop filters
~~~~~~~~~~~~

With the profile's coefficients, in the channel's mode before the switch:

::

   FLL:   carr_w <- carr_w + KF(ferr)
          carr_fr = carr_w
   FLL-assisted PLL and PLL (KFA term in FLL-assisted PLL only):
          carr_a <- carr_a + K3(phi)
          carr_w <- carr_w + carr_a + K2(phi) + KFA(ferr)
          carr_fr = carr_w + K1(phi)
   DLL:   code_w <- code_w + KD2(D)
          dc = sat24(carr_rate - carr_arm)
          code_fr = (code_arm << 16) + ((dc * AID[band]) >>> 16) + code_w + KD1(D)

The lines run in order, so the ``carr_a`` added to ``carr_w`` is the updated
one. ``carr_rate`` (signed) and ``code_rate`` (unsigned) are bits 47:16 of
``carr_fr`` and ``code_fr``, ``sat24`` saturates a signed value to 24 bits, and
``AID`` is the
band's aiding factor (``TLP_AID_L1``, ``TLP_AID_L5``, in 2^-32 chip per
carrier cycle). A zero K3 gives a second-order PLL and a zero KD2 a
first-order DLL. The update sent to the arbiter carries the stored tag, the
two rates and the epoch tag e + 2. At the dump sample of epoch e the channel
has already begun epoch e + 1, so e + 2 is the first epoch the update can reach
on time, and it applies from the first sample of epoch e + 2.

Mode switch
~~~~~~~~~~~

With ``af = |ferr|`` and ``ap = |phi|``, ``fsm <- fsm + ((af - fsm) >>> SM)``
and ``psm <- psm + ((ap - psm) >>> SM)``. Then:

* FLL: ``cnt`` counts consecutive intervals with ``fsm < F_TH`` (else 0), and
  when it reaches ``LCNT`` the mode becomes FLL-assisted PLL and ``cnt`` 0.
* FLL-assisted PLL: if ``fsm > F_DROP`` the mode becomes FLL and ``cnt`` 0.
  Otherwise ``cnt`` counts intervals with ``psm < P_TH`` and at ``LCNT`` the
  mode becomes PLL and ``cnt`` 0. An interval with ``psm >= P_TH`` leaves
  ``cnt`` unchanged.
* PLL: if ``fsm > F_DROP`` the mode becomes FLL and ``cnt`` 0.

The count reaches ``LCNT`` when, after being incremented, it is at least
``LCNT``, so an ``LCNT`` of 0 or 1 switches at the first qualifying interval
and a profile written with a lower ``LCNT`` switches at the next one.

Loop report
~~~~~~~~~~~

Every dump gives one ``loop_rep_t``: channel, tag, epoch, sample index and
flags of the dump, the raw prompt, the power ``min(2^32 - 1, (I^2 + Q^2) >>
16)`` of each of the six taps of the dump itself (not the coherent sums),
whether an interval closed with discriminators, ``phi``, ``ferr`` and ``D`` of
that close (0 otherwise) and the mode after it.
The TLP also keeps the mode array, one ``lock_entry_t`` per channel with the
tag and flags of its last dump (flag bit 0 loop enabled, bits 2:1 mode, the
others 0), all zero after reset. The lock monitor merges it into its register
array.

Acquisition engine
------------------

The acquisition engine searches the L1/E1 band for one code at a time over a
grid of code phases and Doppler bins. It resamples the conditioned L1 stream
to about 4.096 MSa/s and records it in a ring of 65,536 samples. A job freezes
the ring, correlates its newest ``K x N`` samples with the code replica through
one FFT pipeline, sums ``K`` correlation surfaces of ``N`` lags non-coherently
per bin, and reports the strongest peak in a result record. A job with a
channel to arm also sends an ARM command to that channel at the code epoch it
found. ``N`` is 4,096 or 16,384, and one sample is a quarter of a C/A chip.

The arithmetic below is exact and defines every value of the correlation
surfaces. ``>>>`` rounds toward minus infinity, products are exact, and
``clamp(v, lo, hi)`` saturates. ``COS`` and ``SIN`` are the carrier tables of
the engines (Carrier wipe-off and accumulation). ``bitrev(q)`` reverses the
``log2(N)`` bits of q.

Resampler
~~~~~~~~~

The resampler takes every conditioned L1 word that the block sequencer writes
into a block, with its sample index n, its I and Q (``SMP_W`` bits) and the gap
flags of the gap in front of it. A word discarded before it is written (while
no block is free after a gap) is part of that gap, as in the markers. Words
that a later merge discards from the block buffer are included, because their
index is exact. It keeps a carrier phase ``theta``, a resampling phase ``rho``
(both 32 bits, wrapping) and two sums. A word with a gap or time-lost, the
first word after reset and the first word after ``ACQ_CTRL.ENABLE`` is set
restart it: the phases and sums are set to zero before the word is used.
Then, for every word:

::

   c      = theta[31:28]
   mi     = si * COS[c] + sq * SIN[c]
   mq     = sq * COS[c] - si * SIN[c]
   theta  = theta + ACQ_IF
   sum_i  = sum_i + mi,  sum_q = sum_q + mq
   {carry, rho} = rho + ACQ_RS_RATE          (33-bit sum)

With ``carry`` set the word ends a resampled sample ``(Q(sum_i), Q(sum_q))``,
and the sums return to zero. With shift ``s = ACQ_CTRL.RS_SHIFT``,
``Q(v) = clamp((v + 2^(s-1)) >>> s, -7, 7)`` for s from 1 to 12, and
``clamp(v, -7, 7)`` for s = 0. The sample's tag is the index n of the word
that ended it and ``rho`` after the add. ``ACQ_RS_RATE`` must be at least
2^28, so that a sample never sums more than 16 words. A restart word never
ends a sample.

The end of a resampled sample lies at ``t = n + 1 - rho * ACQ_RS_PERIOD /
2^56`` in sample periods, where ``ACQ_RS_PERIOD`` is the length of a resampled
sample in ``2^-24`` sample periods (``2^56 / ACQ_RS_RATE``, rounded by the
host). The reset values give 4.096 MSa/s at 61.38 MSa/s.

Capture ring
~~~~~~~~~~~~

The ring holds 65,536 resampled samples. It is either recording or frozen.
It keeps the write pointer, the unbroken count ``u`` (0 to 65,536), the
capture number (16 bits, wrapping) and the tag of the newest sample written.

* While recording, every resampled sample is written at the write pointer,
  the pointer advances and ``u`` increments, saturating at 65,536. A restart
  of the resampler sets ``u`` to 0 and increments the capture number.
* While frozen, resampled samples and the restarts of counted gaps are
  ignored, so the frozen contents stay unbroken. A time-lost gap while frozen
  sets ``u`` to 0, because sample indices after it no longer give the time of
  the frozen samples, so no job taken later uses them.
* Recording resumes when a job ends and nothing waits, when a job is taken
  that does not run on the frozen data, and when a stale request is dropped and
  nothing else waits (see Jobs). Resuming sets ``u`` to 0 and increments the
  capture number, because the frozen time is a break.
* With ``ACQ_CTRL.ENABLE`` clear the ring records nothing and ``u`` is 0.
  After reset ``ENABLE`` is clear and the capture number is 0.

Every sample held in the ring belongs to the capture number in force when it
was written, so the newest ``u`` samples are one unbroken capture.

Jobs
~~~~

Jobs come from a host queue of eight entries and from the sequencer's narrow
requests. A job is pushed by ``JOB_PUSH``, which copies the staging registers
(``JOB_CODE`` to ``JOB_PER_AID``) into the queue, with K clamped to 1 to
``65,536 / N`` and the bin count to 1 to 64. The tag of a job with a channel
to arm is the channel's generation tag at the push. A push to a full queue is
refused: nothing is queued, ``ACQ_PUSH_DROP`` increments, ``ACQ_STATUS.FULL``
and the ``ACQ_FULL`` interrupt status are set, and the staging registers keep
their values.

A narrow request carries a channel, the channel's tag and a complete job. It
sets the channel's bit in a 60-bit request map and replaces any request of that
channel still waiting. A host ASSIGN, ARM or STOP accepted for a channel
clears its bit, and other host commands leave it. When no job runs and
``ACQ_CTRL.ENABLE`` is set, a job is taken. Requested channels are taken in
round-robin order, starting after the channel taken last. After reset the
order starts at channel 0. When requests and
queued host jobs both wait, the two sources alternate, starting with a request.
A narrow request whose tag differs from the channel's tag when it is taken is
dropped, with no search and no record.

Let ``L = K x N``. A job takes its data as follows:

* A job pushed with ``reuse`` that finds the ring frozen with ``u >= L``
  starts at once on the frozen data, which have not changed since the previous
  job, and its record carries ``REUSED``.
* Any other job that finds the ring frozen resumes recording.
* A job that finds the ring recording waits until ``u >= L``, then freezes the
  ring and starts. It carries ``WAITED`` if it had to wait for samples.
* A job pushed with ``reuse`` carries ``REUSE_REQ``. Without ``REUSED`` it was
  run on fresh data as a normal job.

So reuse jobs share one capture when they are queued before the job that
freezes it ends, and every other job runs on samples recorded after it was
taken, apart from the newest ones already held. The job's data are the L newest
samples ``d_0`` (oldest) to ``d_(L-1)``, and every result carries the capture
number. A job ends when its record is presented to the record writer. When the
job ends, the ring stays frozen if a request or a queued job is waiting at
that cycle, and recording resumes otherwise.

Clearing ``ENABLE`` does not stop a running job, and a job that is waiting
for samples when it is cleared waits until it is set again. The host keeps ``ACQ_IF``, ``ACQ_RS_RATE``
and ``ACQ_RS_PERIOD`` unchanged while a job waits or runs. A job that waits
for samples which never come (a time-lost gap or a restart every few
milliseconds) waits until they do.

Search arithmetic
~~~~~~~~~~~~~~~~~

Bin b (0 to ``nbins - 1``) has the Doppler ``f_b = center + (b -
floor(nbins / 2)) * step`` and the wipe-off rate ``w_b = (f_b * ACQ_RS_PERIOD)
>>> 24``, both taken modulo 2^32, with ``f_b`` signed and ``ACQ_RS_PERIOD``
unsigned in the product.

The code replica has N samples. Its chip index starts at 0 and its fraction
``g`` (32 bits) at ``rate >> 1``. After each sample ``g = g + rate``, and a
carry advances the chip index, which returns to 0 after ``len_m1``. The chip
bits follow the code rules of the engines (LFSR pair with reload, or memory
code), with both LFSRs loaded with ``init`` at chip 0 of every period; no
secondary code is applied. Replica sample m is ``(+127, 0)`` for chip bit 0 and
``(-127, 0)`` for chip bit 1, negated when ``boc`` is set and bit 31 of ``g``
is set. ``rate`` is below 2^32.

Forward frame k (0 to K-1) of bin b takes, for m = 0 to N-1 and ``j = k * N +
m``, the sample ``d_j`` wiped by ``psi = (j * w_b) mod 2^32``: with
``c = psi[31:28]``, the input is ``(di * COS[c] + dq * SIN[c], dq * COS[c] - di
* SIN[c])``.

The FFT below turns the replica into the code spectrum ``S``, stored as it
leaves the pipeline, and each forward frame into ``X``. At output position q
the product is

::

   pr = xr * sr + xi * si
   pi = xi * sr - xr * si
   yr = clamp((pr + r) >>> prod_shift, -32767, 32767)
   yi = clamp((pi + r) >>> prod_shift, -32767, 32767)

with ``r = 2^(prod_shift - 1)``, or 0 when ``prod_shift`` is 0. The inverse
frame takes input ``(yr, -yi)`` of output position ``bitrev(m)`` as its input
m, so its input runs in frequency order. Its output at position q is the
correlation at lag ``bitrev(q)``, and its power is ``min((re^2 + im^2) >>
pwr_shift, 2^24 - 1)``. The accumulator of each lag takes the power of frame
0 and adds that of every later frame of the bin, saturating at 2^24 - 1.

After the last frame of a bin, the lags of the code window ``[ws, ws + wl)``
are searched, with ``ws = win_start mod N``, and ``wl = N - ws`` when
``win_len`` is 0 and ``min(win_len, N - ws)`` otherwise. With A the
accumulated surface and ``W = excl``:

* the peak is the largest A of the window, at the lowest lag p that holds it;
* the second peak is the largest A at the lags l of the window with ``|l -
  p| > W``, or 0 when there are none (no wrap around the frame);
* the noise sum and count are the sum and number of those same lags.

The job's result is the bin with the largest peak (the lowest bin on ties).
It is detected when ``noise_sum > 0``, ``peak * noise_cnt * 16 > th_noise *
noise_sum`` and ``peak * 256 > th_second * second``. A window of ``2W + 1``
lags or fewer has no noise lags and never detects. A code shorter than the
frame repeats in it, and so does its peak, so the window must then span one
code period. The result gives the code epoch only when the frame holds a whole
number of code periods.

FFT
~~~

Every transform is the radix-2^2 decimation in frequency below, on 16-bit
components, for ``N = 4^M``. A block of length ``L > 1`` at positions ``o`` to
``o + L - 1`` is processed in place, and then each of its four quarters as a
block of length L/4, down to length 1. For n from 0 to L/4 - 1, with
``a0..a3`` the values at ``o + n``, ``o + n + L/4``, ``o + n + L/2`` and ``o
+ n + 3L/4``:

::

   h(v)  = (v + v[1]) >>> 1                     per component
   t0 = h(a0 + a2)    t2 = h(a0 - a2)
   t1 = h(a1 + a3)    t3 = h(a1 - a3)
   u0 = sat(t0 + t1)           u1 = sat(t0 - t1)
   u2 = sat(t2 + mj(t3))       u3 = sat(t2 - mj(t3))

where ``v[1]`` is bit 1 of the two's complement v, so a half rounds to the even
neighbour and the halving has no bias, ``mj(x + jy) = y - jx`` (multiplication by -j, computed without
overflow) and ``sat`` clamps each component to -32768..32767. ``u0..u3`` go to
the same four positions, multiplied by the twiddles ``W^0``, ``W^(2n)``,
``W^n`` and ``W^(3n)`` of ``W = exp(-2 pi j / L)``. A twiddle is ``wr = rint(2^14
cos(2 pi e / L))``, ``wi = rint(-2^14 sin(2 pi e / L))``, and the product
with ``u`` is

::

   re = sat((ur * wr - ui * wi + 2^13) >>> 14)
   im = sat((ur * wi + ui * wr + 2^13) >>> 14)

so ``W^0`` leaves a value unchanged. Output position q holds frequency
``bitrev(q)`` scaled by ``2^-M``. A 4,096-point transform is the same
computation with M = 6, which in the 16,384-point pipeline is its last six
stages.

Arm and result
~~~~~~~~~~~~~~

With ``(n_last, rho_last)`` the tag of the newest sample of the job's data
and p and ``f`` the lag and Doppler of the best bin, the result gives the
sample index of the code epoch that starts the replica at lag p of the first
frame, in 48.16 fixed point, together with the code period at that Doppler:

::

   target = ((n_last + 1) << 16) - ((rho_last * ACQ_RS_PERIOD) >> 40)
            - (((L - p) * ACQ_RS_PERIOD) >> 8)                 (mod 2^64)
   period = period0 - ((f * per_aid) >>> 32)                  (mod 2^40)

A job with ``arm_en`` set whose result is detected arms its channel through the
sequencer port of the command arbiter with that target and period, the job's
epoch and secondary index, carrier rate ``ACQ_IF + f``, code rate ``code_rate0
+ ((f * TLP_AID_L1) >>> 32)`` and no code offset. If the channel's tag differs
from the job's tag when the result is ready, no arm is sent and the record
carries ``STALE``, whether or not the job detected. A channel number above 59
counts as stale. If a time-lost gap is marked after the job's data were frozen
and before its arm is presented to the arbiter, a job that would arm sends no
arm and its record carries ``TIME_LOST``, because the sample index no longer gives the time of the
data. An arm already presented is held until the arbiter takes it.
The arbiter discards the arm as well if the tag changes before it is written.
``per_aid`` is ``period0 * 2^32 / f_c`` with ``f_c`` the carrier frequency in
``2^-32`` cycle per sample (for example 156,724,663 for the 1 ms C/A code at
61.38 MSa/s).

Every job that runs presents one acquisition record, and its words 0 to 7 also
appear in ``ACQ_RESULT0`` to ``ACQ_RESULT15`` (sequence number zero). The job
time in the record counts processing cycles from the push, or from the
acceptance of the narrow request, to the cycle the record is presented.

Timing
~~~~~~

A job first transforms the replica, then streams its frames through the one
pipeline back to back in the order ``F0 F1 I0 F2 I1 ...`` over all bins, with
the forward frames of the next bin following those of the current one, and
ends with a flush frame. An inverse frame waits only until the bank of the
reorder buffer that it reads is complete, which costs one pipeline depth
before the first and the last inverse frame of a job. The frame after the
first inverse frame of a bin waits until the previous bin's window has been
searched. A job therefore takes about ``(2 + 2 x nbins x K) x N`` cycles plus
the final window search once its data are held. The C/A search of 21 bins with
K = 10 and N = 4,096 must finish in under 2,000,000 cycles from the push when
the ring already holds 10 ms and no other job runs or waits.

Lock monitor
------------

The lock monitor takes every loop report of the loop processor, keeps its own
state for each channel, and decides whether the channel still tracks the
signal it was started on. It raises actions for the recovery sequencer, gives
bit and secondary edges to the loop processor, and keeps the register array
of C/N0 and lock flags that the measurement latch copies. The arithmetic below
is exact. ``>>>`` rounds toward minus infinity, products are exact, and
``bitlen(m)`` is the number of bits of the unsigned value m (0 for 0). Sums
saturate at these widths: ``nf`` 42 bits, the window sums ``wp``, ``wve``,
``wvl`` and the side-peak sums 38 bits, ``sW`` 37 bits, ``ANB``, ``AND`` and
``AWB`` 52 bits signed. ``sI`` and ``sQ`` (25 bits) cannot overflow, and C/N0
plus ``XC_GAP`` is compared at 9 bits.

Settings
~~~~~~~~

Each channel has lock settings (``lock_cfg_t``) written by the ``LOCK``
command from ``LOCK_CFG`` and ``LOCK_CODE_OFS``: recovery enable, BOC
side-peak test, cross-correlation test (``xc_weak``), pilot, lock profile (0
to 3), requeue template (0 or 1), bit length ``bit_len`` in epochs (0 taken as
1), partner channel and its valid bit, the epoch ratio R (partner epoch length
over the channel's own, 0 taken as 1) and the signed code offset of partner
arms. A lock profile (``lock_prof_t``) is written by ``LPROF_CMD``. All are
zero after reset. The ``LOCK`` command does not change the tag and does not
reinitialize the channel, and the new settings apply from the next report
taken. The lock monitor also records, from the command RAM writes of the
arbiter, each channel's band and secondary code (``CRAM_CFG``), and its
carrier rate, arm epoch and arm secondary index (``CRAM_ARM``, and the
carrier rate of ``CRAM_UPD``).

In the rules below P is the channel's lock profile, r the report, ``pwr[x]``
the report's tap powers, (I, Q) its raw prompt, and ``skip`` any of the flags
``late``, ``gap``, ``time_lost``, ``slewed`` and ``dump_lost``. A profile
field written as 0 is taken as 1 where the text says so.

Reports
~~~~~~~

Reports enter a queue of 64 entries and are processed one at a time in
order, each completely before the next. The steps below run in the order of
these sections, so the outage test uses the noise floor updated by the same
report. A report that finds the queue full is
dropped and counted in ``LOCK_DROP``. A channel is reinitialized by its first
report after reset and by a report whose tag differs from the stored tag: its
whole state is cleared, the tag is stored, ``e0 = r.epoch``, the previous
epoch is taken as ``r.epoch - 1``, the bit position ``pos`` is 0, the
hold-off starts and its register-array entry becomes the tag with zero C/N0,
C/N0 not valid and zero flags. A report
with the ``first`` flag also restarts the hold-off, with the window sums,
the low-window count and the loss state cleared. Let ``cont`` be set when
``r.epoch`` is the previous epoch plus one (mod 2^16). At every report after
the reinitialization ``pos`` advances by ``(r.epoch - previous epoch) mod
2^16``, modulo the bit length B, and the previous epoch is then set to
``r.epoch``. Positions are therefore exact across the wrap of the 16-bit
epoch count.

Noise floor
~~~~~~~~~~~

``nf`` (2^-8 units of tap power) and a count ``nc`` (0 to 255) follow the
noise tap on every report:

::

   s  = min(bitlen(nc), P.nf_k)
   nf = nf + (((pwr[N] << 8) - nf) >>> s)
   nc = min(nc + 1, 255)

so the first report sets ``nf`` and the next ones average with a growing
time constant up to ``2^nf_k`` reports (an ``nf_k`` above 8 acts as 8).

Outage and hold-off
~~~~~~~~~~~~~~~~~~~

Reports are grouped into windows of ``P.out_w`` reports (0 taken as 1)
counted from the reinitialization. Each window sums ``pwr[P]``, ``pwr[VE]``
and ``pwr[VL]`` into ``wp``, ``wve`` and ``wvl``. At the report that ends a
window, unless the channel is lost:

* During the hold-off, the hold-off ends when ``wp > wve`` and ``wp > wvl``,
  or when it has lasted ``P.hold_max`` windows (0 and 1 end it at its first
  window). Its end sets the code-lock flag.
* Otherwise the window is low when ``(wp << 12) < P.out_th * nf``. A low
  window increments the low-window count and any other window clears it. When
  the count reaches ``P.out_n`` (0 taken as 1) the channel is lost: the
  action ``LOSS`` (cause 1, outage) is raised, the code-lock and phase-lock
  flags and C/N0 valid are cleared, and no window is tested again until the
  hold-off restarts.

``out_th`` is therefore the threshold on the window sum in 2^-4 of the
per-report noise floor. The sums then restart.

Bit sync
~~~~~~~~

With B the channel's bit length and ``pos`` the report's bit position. For a
data channel (pilot clear) with B of 2 or more
and no bit sync yet, a report is a transition candidate when the loop mode of
the report is PLL, ``cont`` holds, ``skip`` is clear and the previous
report's sign is valid. A candidate whose sign of I (set for I < 0) differs
from the previous report's sign increments bin ``pos`` of a histogram of B
bins (6 bits each). The maximum bin, its count and the runner-up count are
kept as bins increment: with v the new count, if the bin is the maximum bin
its count becomes v, otherwise if v exceeds the maximum count the old maximum
count becomes the runner-up and the bin becomes the maximum, otherwise if v
exceeds the runner-up it becomes the runner-up. Bit sync is found when the
maximum count is at least ``P.bs_min`` and exceeds the runner-up by at least
``P.bs_gap``. A histogram whose maximum count reaches 63 without sync is
cleared. The sign of every report is kept as the previous sign, valid when
the mode is PLL and ``skip`` is clear. A data channel with B = 1 finds bit
sync at its first report in PLL mode, with edge bin 0.

At bit sync the edge bin is the maximum bin and the sync flag is set. The
report's place in its bit is ``q = (pos - edge bin) mod B``, and the edge
``r.epoch - q`` (mod 2^16), the first epoch of the report's bit, is sent to the
loop processor and the sequencer. An edge is always that recent, so it stays
within the loop processor's signed 16-bit distance.

Secondary sync
~~~~~~~~~~~~~~

A pilot channel whose secondary code has S = ``sec_len_m1 + 1`` of 2 or more
looks for the secondary phase. Its replica index u is the index the engine
uses in the report's epoch: at the reinitialization ``u = (arm sec_idx +
r.epoch - arm epoch) mod S``, and at every later report u advances by
``r.epoch - previous epoch`` modulo S. A jump of S epochs or more stops the
search until the next reinitialization. Each report gives the raw secondary
sign ``y = (I < 0) xor c[u]``, where c is the channel's secondary code. The
last S values of y are kept, with y0 the newest, and their count restarts at
1 whenever the report is not in PLL mode, ``cont`` fails or ``skip`` is set.

When S values are held, the channel has no secondary sync and no offset is
held off (below), the offsets d = 0 to S-1 are tried, one per cycle:

::

   a(d) = number of j in 0..S-1 with y_j == c[(u - j + d) mod S]

Sync is found at the lowest d with ``a(d) = S`` or ``a(d) = 0``. The sync
flag is set. If d is not 0 the action ``SEC_SET`` is raised with the index
``(u + 2 + d) mod S`` of epoch ``r.epoch + 2``. The edge sent to the loop
processor and the sequencer is the epoch at or after ``r.epoch + 2`` whose
corrected index is 0, that is ``r.epoch + 2 + ((S - x) mod S)`` with x the
index of epoch ``r.epoch + 2``. With d = 0 the edge is sent at once,
otherwise at the first report whose epoch is ``r.epoch + 2`` or later, so the
loop processor never uses it on a dump wiped with the old index. From the
report that finds sync on, the lock monitor keeps the true index ``t = (u +
d) mod S`` of each report's epoch, advanced like u, and no search runs again
until the next reinitialization.

C/N0 and phase lock
~~~~~~~~~~~~~~~~~~~

From the report after the one that finds sync, the narrowband-wideband power
ratio runs over intervals of M reports: M = B and intervals aligned to the bits for a data
channel, and M = ``P.nw_m`` (0 taken as 1) counted from the first report after
sync for a pilot. With q the report's place in its interval:

::

   q == 0:      sI = sQ = sW = 0, ok = 1
   every report ok = ok and not skip and (q == 0 or cont)
                sI += I >>> 8,  sQ += Q >>> 8,  sW += pwr[P]
   q == M - 1 and ok:
                ANB += sI^2 + sQ^2,  AND += sI^2 - sQ^2,  AWB += sW,  n += 1

When n reaches ``P.nw_k`` (0 taken as 1) the estimate is made, and ANB, AND,
AWB and n are cleared. With ``A = ANB - AWB`` and ``B' = M * AWB - ANB``:

* A <= 0 gives C/N0 0 and B' <= 0 gives C/N0 255.
* Otherwise ``e = bitlen(A) - bitlen(B')``, the larger of the two is shifted
  right by ``|e|`` so both have the same bit length, then both are shifted right
  by ``max(0, bitlen - 18)``. ``z = ratio(A', B'')`` is the CORDIC linear
  ratio of the loop processor (CORDIC section), between 2^14 and 2^16. With
  ``b = bitlen(z)`` and the six bits of z below its leading one as the index
  i, ``lg = 1024 * (e + b - 16) + LOG2[i]``, where ``LOG2[i] = round(1024 *
  log2(1 + (i + 0.5) / 64))``, and ``C/N0 = clamp(((lg * 12330) >>> 20) +
  P.cn0_bias, 0, 255)`` in 0.25 dB-Hz.

The estimate sets C/N0 and C/N0 valid, except that a lost channel keeps
C/N0 not valid. The phase-lock flag
becomes ``(AND << 8) > P.pli_th * ANB``. ``cn0_bias`` is ``-10 log10(T)`` in
0.25 dB for the epoch length T (120 for 1 ms). A data channel with B = 1 reads
C/N0 0.

Each bit end (q = M - 1) of a data channel with bit sync gives a bit event
with the sign of sI, the report's dump sample index as the bit end, and valid
when ``ok`` is set and the mode is PLL.

Slips and side peaks
~~~~~~~~~~~~~~~~~~~~

A report that closed an interval in PLL mode with ``|phase_err| > P.slip_th``
increments the two-bit slip count (wrapping) in the flags.

For a channel with ``boc`` set, every report with ``skip`` clear counts into a
window of ``P.sp_w`` reports (0 taken as 1): the count of reports with
``pwr[VE] > pwr[P]`` or ``pwr[VL] > pwr[P]``, and the sums of ``pwr[VE]`` and
``pwr[VL]``. At the end of a window whose count is at least ``P.sp_n`` (0 taken
as 1) the action ``SIDE_PEAK`` is raised with direction 1 (advance) when the
very-early sum is the larger and 2 (retard) otherwise. The window then
restarts.

The engine holds one pending code offset per channel, so the lock monitor
spaces the actions that use it. After a ``SIDE_PEAK`` or ``SEC_SET`` raised at
epoch e, reports of epochs up to ``e + 2`` (a signed 16-bit difference) count
into no side-peak window and run no secondary search, and the side-peak window
restarts at the first report after them.

Cross-correlation
~~~~~~~~~~~~~~~~~

``XC_TABLE_L1`` and ``XC_TABLE_L5`` each name up to eight strong channels of
their band. Every bit event of a channel named in its band's table shifts its
sign and valid bit into that entry's 32-bit history and records its bit end.
A bit event whose tag differs from the tag stored with the entry clears the
history first.

A channel with ``xc_weak`` set keeps its previous bit event (sign, valid bit
and bit end). At each of its bit events, that previous bit, when it is valid,
is compared with every entry j of its band in order, and the new bit then
becomes the previous one. Comparing one bit late makes sure the strong bit
that ends up to half a bit after the weak one has already been recorded. Entry j is eligible when it is valid,
names another channel s, holds at least one bit, the Doppler test passes and
the C/N0 of s in the register array is at least the weak channel's plus
``XC_GAP`` (values of entries whose C/N0 is not valid are taken as 0). The
Doppler test takes ``D = rate(w) - rate(s)`` as a signed 32-bit value. With
``XC_MOD`` zero, ``m = |D|``. Otherwise ``q = (D * XC_INV) >>> 32`` (``XC_INV``
unsigned), ``r = D - q * XC_MOD`` brought into 0 to ``XC_MOD - 1`` by adding or
subtracting ``XC_MOD`` once, and ``m = min(r, XC_MOD - r)``. It passes when
``m <= XC_TOL``. With ``h = XC_BIT`` and ``d`` the strong bit end minus the
end of the weak bit being compared, that bit meets the strong bit k (0 the newest, k = 0, 1 or
2) when ``|d - k * h| < h / 2``, taking the lowest such k.

For an eligible entry whose bit k is valid, the pair's counts advance: the
window count n and, when the signs are equal, the agreement count a. When n
reaches ``XC_LEN`` the window is qualifying when ``a >= XC_HI`` or ``a <=
XC_LO``, and a qualifying window increments the pair's window count while any
other clears it, and n and a restart. When the window count reaches
``XC_WINDOWS`` the action ``XCORR`` is raised with the strong channel s, and
the counts of all pairs of the weak channel are cleared. For an entry that is
not eligible, or whose bit k is missing or not valid, the pair's three counts
are cleared. The defaults (32 bits, 28 and 4, 24 windows) require 768 bits of
agreement, longer than any run of navigation data that satellites share. A
pilot channel is never tested.

Register array and stalls
~~~~~~~~~~~~~~~~~~~~~~~~~

The register array holds one ``lock_entry_t`` per channel: the tag, C/N0 and
its valid bit, and the flags (0 loop enabled and 2:1 mode, taken from the
loop processor's mode array when its tag is the same and 0 otherwise, 3 code
lock, 4 phase lock, 5 bit or secondary sync, 7:6 slip count). An entry
changes when its report's processing ends. ``LOCK_STATE`` reads it.

When the input has been stalled (``STATUS.STALLED``) for ``LOCK_STALL``
consecutive cycles (0 never), every entry's C/N0 valid, code-lock and
phase-lock flags are cleared in one cycle, and the sequencer gets a 60-bit map
of the channels whose code-lock flag was set, which it takes as ``LOSS``
(cause 2, stall) for each of them. This map does not pass through the action
queue, so no loss is dropped. Each such channel is lost as from its next
report.

A ``LOOP`` command to a channel that has sync when the command arrives makes
the lock monitor send an edge again at the channel's next report, so the host
can change the loop settings without knowing the edge. It is ``r.epoch - q``
for a data channel and ``r.epoch - t`` for a pilot, the first epoch of the
report's bit or secondary period.

Actions raised by one report go to the sequencer in the order loss, side
peak, cross-correlation, secondary index, through a queue of eight entries.
An action that finds it full is dropped and counted in ``LOCK_DROP``.

Recovery sequencer
------------------

The recovery sequencer turns actions into channel commands, narrow
acquisition requests and event records. It owns the sequencer port of the
command arbiter, which it shares with the arms of the acquisition engine.
Acquisition arms go first.

Requests
~~~~~~~~

Every action raises an event and, where recovery applies, a request. Recovery
applies when ``REC_CTRL.ENABLE`` and the channel's ``rec_en`` are set.

.. list-table::
   :header-rows: 1

   * - action
     - event
     - request
   * - ``LOSS``
     - ``EV_LOSS``
     - requeue for an L1/E1 channel, partner start for an L5/E5a channel
       with a partner, drop otherwise
   * - ``XCORR``
     - ``EV_FALSE_LOCK`` (kind 2, strong channel)
     - as for ``LOSS``
   * - ``SIDE_PEAK``
     - ``EV_FALSE_LOCK`` (kind 1, direction)
     - re-center
   * - ``SEC_SET``
     - ``EV_SEC_SYNC`` (index)
     - index correction

A ``LOCK`` command with ``start`` set raises a partner start for a channel
with a partner, with the channel's current tag, whatever the enables.

Each kind of request is a 60-bit map with the tag of the report that raised
it, its direction or index, and for requeues a failure count. A new request
replaces a waiting one of the same kind and channel. A host ``ASSIGN``,
``ARM`` or ``STOP`` accepted for a channel clears all its requests, its
failure count and its wait for a result. The sequencer takes one request at
a time, in the order index correction, re-center, requeue, partner start, and
within a kind the lowest waiting channel above the one taken last, wrapping.
After reset the order starts at channel 0.
A request whose tag differs from the channel's tag in ``CH_STATE`` when it is
taken is dropped with no command and no event.

A command of the sequencer is applied when, in the cycle the arbiter takes
it, the channel's tag equals the command's tag. Otherwise the arbiter
discards it, and the sequencer drops the request with no event.

Actions
~~~~~~~

* Index correction: ``OFFSET`` with rate 0, epoch ``r.epoch + 2`` and
  ``sec_set`` with the index.
* Re-center: ``OFFSET`` with epoch ``r.epoch + 2`` and rate ``+slew`` for
  direction 1 or ``-slew`` for direction 2, with ``slew`` from the channel's
  lock profile. ``EV_RECENTER`` (direction) follows once it is applied.
* Requeue: a ``STOP`` if the channel's ``CH_STATE.run`` is set, then a narrow
  request to the
  acquisition engine with the channel and its tag after the stop, and
  ``EV_REQUEUE`` (failure count, bit 8 set for a warm search). The channel
  then waits for its result. With F the failure count, the template is the
  channel's and the search uses ``nbins`` while ``F < max_narrow``,
  ``nbins_warm`` while ``F < max_narrow + max_warm``, and otherwise the
  channel is dropped instead (``EV_DROP``, cause 2).
* Drop: a ``STOP`` if ``CH_STATE.run`` is set and ``EV_DROP`` (cause 1).
* Partner start: when the partner p's register-array entry has a tag other
  than p's current tag, no code lock, or p has no clean report under that tag,
  the request is dropped with a ``STOP`` if the channel is running and
  ``EV_DROP`` (cause 3, partner not locked). Otherwise the arm below is sent.
  The host must rewrite a channel's partner setting when it reassigns the
  partner.

The narrow job is built from the template and the channel. It has the
template's identifier, N, K, bin count, step, exclusion, scales, thresholds,
replica rate, ``code_rate0``, ``period0`` and ``per_aid``, the code of the
channel's last ``ASSIGN`` (source, BOC, length, memory base, both LFSRs), the
centre ``rate(c) - ACQ_IF``, every lag, no reuse, and an arm of the channel
with epoch 0 and secondary index 0.

Results
~~~~~~~

The sequencer watches the acquisition records. A wait also ends, with no
event, as soon as the channel's tag in ``CH_STATE`` differs from the tag of its
request, for example after a host job armed the channel and the narrow request
was dropped as stale. The arm of the channel's own narrow job is the
exception: an acquisition arm that the arbiter applies with the request's tag
moves the wait to the new tag, so the job's record still ends it. Taking a requeue ends any earlier wait of the channel. A
record with ``NARROW`` set for a channel that waits, with the tag of its
request, ends the wait:

* ``ARMED``: ``EV_REACQUIRED`` and the failure count returns to 0.
* ``STALE``: nothing more.
* ``TIME_LOST``: the requeue is raised again with the same count.
* otherwise (not detected): the failure count increments and the requeue is
  raised again.

Partner starts
~~~~~~~~~~~~~~

With p the partner, its last report (epoch ``e_p``, dump sample index
``n_p``), its carrier rate ``rate(p)`` and R the channel's epoch ratio, the
arm of channel c is:

::

   f1     = rate(p) - ACQ_IF                                   (signed 32)
   f5     = (f1 * L5_SCALE) >>> 32,  L5_SCALE = round(2^32 * 115 / 154)
   carr   = f5 + REC_L5_IF
   code   = REC_L5_CODE_RATE0 + ((f5 * TLP_AID_L5) >>> 32)
   period = REC_L5_PERIOD0 - ((f5 * REC_L5_PER_AID) >>> 32)   (mod 2^40)
   target = (n_p << 16) - 2^15                                  (48.16)
   epoch  = (e_p + 1) * R                                       (mod 2^16)
   k      = (phase_p + 1) mod L_p
   sec    = (k * R) mod S                      if p has sync, else 0
   ofs    = code_ofs of channel c

The last report of p is its last report with ``skip`` clear. ``phase_p`` is
the position of that report's epoch in p's bit (``q`` for a data channel) or
its true secondary index (t for a pilot), and ``L_p`` is p's bit length or
secondary length. S is the secondary length of channel c. The target is the
start of p's epoch ``e_p + 1`` within half a sample, and both codes start
together at the satellite. The
start raises ``EV_PARTNER_START`` (partner channel) once the ``ARM`` is
applied. The new channel is held off by its lock monitor as after any start,
and one without an edge from its partner finds its secondary phase by
secondary sync.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

Events go to the record writer through a queue of eight entries. An event
that finds it full is dropped and counted in ``REC_EVENT_DROP``. Detection
events carry the report's dump sample index, and the others the sample index
when they are raised (so does ``EV_LOSS`` of a stall). The tag is that of the
request. ``EV_LOSS`` and
``EV_FALSE_LOCK`` set the ``LOSS`` interrupt status, and ``EV_REACQUIRED``,
``EV_PARTNER_START`` and ``EV_DROP`` set ``RECOVERY``, whether or not the
event is recorded.

Records
-------

Records are written in units of 32 bytes, little-endian 64-bit words. Every
record starts with this header word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - type (``REC_CORR`` 0x01, ``REC_MEAS_HDR`` 0x02, ``REC_MEAS_CH`` 0x03,
       ``REC_ACQ`` 0x04, ``REC_EVENT`` 0x10)
   * - 15:8
     - length in 32-byte units
   * - 23:16
     - channel, 0xFF for none
   * - 31:24
     - generation tag
   * - 47:32
     - sequence number
   * - 63:48
     - type-specific

The sequence number increments for every record presented to the writer,
including dropped ones, so the first record written after a drop shows the gap.
The first record presented after reset has sequence number 0.

Correlator record (2 units):

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - header, bits 55:48 low byte of the epoch count of the ended epoch,
       bits 63:56 flags (0 late, 1 blank, 2 gap, 3 time_lost, 4 slewed,
       5 first, 6 dump_lost)
   * - 1
     - bits 47:0 dump sample index, bits 63:48 flagged-sample count
       (saturating)
   * - 2 to 7
     - VE, E, P, L, VL, N: I in bits 31:0 and Q in bits 63:32, each sign
       extended from ``ACC_W`` bits

Measurement header record (1 unit), channel 0xFF, tag 0, header bits 63:48
the set number:

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 1
     - bits 47:0 latched sample index, 48 moved (latched index differs from
       the requested one), 49 one-shot
   * - 2
     - bits 47:0 requested index, bits 63:48 ``MEAS_OVERRUN`` when the epoch
       was marked (saturating)
   * - 3
     - bits 59:0 running channels of the set

Measurement channel record (2 units), header bits 63:48 the set number:

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 1
     - bits 15:0 epoch count, 29:16 chip index, 63:32 code fraction
   * - 2
     - bits 31:0 carrier cycles, 63:32 carrier phase
   * - 3
     - bits 31:0 carrier rate, 63:32 code rate
   * - 4
     - bits 15:0 flagged-sample count, 23:16 lock flags, 31:24 C/N0 in
       0.25 dB-Hz, 32 C/N0 valid
   * - 5 to 7
     - zero

Acquisition record (2 units), header bits 55:48 the job identifier and bits
63:56 the flags (0 ``DETECTED``, 1 ``ARMED``, 2 ``REUSE_REQ``, 3 ``REUSED``,
4 ``NARROW``, 5 ``STALE``, 6 ``WAITED``, 7 ``TIME_LOST``). The channel and tag are those of
the job's arm, or 0xFF and 0 for a job without one.

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 1
     - bits 23:0 peak, 47:24 second peak, 63:48 capture number
   * - 2
     - bits 37:0 noise sum, 53:38 noise count, 59:54 best bin, 60 N is
       16,384
   * - 3
     - bits 13:0 peak lag, 20:16 K, 63:32 job time in cycles (saturating)
   * - 4
     - bits 47:0 index ``n_last`` of the newest sample of the data
   * - 5
     - bits 31:0 ``rho_last``, 63:32 Doppler ``f`` of the best bin
   * - 6
     - code epoch target, 48.16
   * - 7
     - bits 39:0 code period, 24.16

Event record (1 unit):

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - header, bits 55:48 event code, bits 63:56 zero
   * - 1
     - bits 47:0 sample index
   * - 2
     - bits 31:0 argument
   * - 3
     - zero

.. list-table::
   :header-rows: 1

   * - event
     - code
     - index
     - argument
   * - ``EV_GAP``
     - 0x01
     - marker sample
     - gap count
   * - ``EV_TIME_LOST``
     - 0x02
     - marker sample
     - cause (1 saturated, 2 restart, 3 stall, 4 over range)
   * - ``EV_DUMP_LOST``
     - 0x03
     - dump sample
     - ``DUMP_LOST`` when the event is sent, counting this loss and every
       earlier one
   * - ``EV_STALL``
     - 0x04
     - next expected index
     - 0
   * - ``EV_LOSS``
     - 0x05
     - dump sample
     - cause (1 outage, 2 stall)
   * - ``EV_FALSE_LOCK``
     - 0x06
     - dump sample
     - 7:0 kind (1 side peak, 2 cross-correlation), 15:8 direction or
       strong channel
   * - ``EV_RECENTER``
     - 0x07
     - when raised
     - direction (1 advance, 2 retard)
   * - ``EV_REQUEUE``
     - 0x08
     - when raised
     - 7:0 failure count, 8 warm search
   * - ``EV_REACQUIRED``
     - 0x09
     - when raised
     - 0
   * - ``EV_DROP``
     - 0x0A
     - when raised
     - cause (1 no recovery path, 2 failures, 3 partner not locked)
   * - ``EV_PARTNER_START``
     - 0x0B
     - when raised
     - partner channel
   * - ``EV_SEC_SYNC``
     - 0x0C
     - dump sample
     - secondary index of the corrected epoch

Ring and DMA
~~~~~~~~~~~~

The ring is ``2^RING_SIZE_LOG2`` bytes at ``RING_BASE`` (32-byte aligned).
``RD_PTR`` is written by the host and ``WR_PTR`` is kept by the hardware, both
byte offsets into the ring. The ring is empty when they are equal, so it holds
at most ``size - 32`` bytes. A record that does not fit is dropped and counted
in ``REC_DROP``. Records may wrap across the end of the ring.

Every unit is written as one aligned INCR burst of four 8-byte beats with ID 0,
``awcache`` 0011 and ``awprot`` 000, so no burst crosses 4 KB. Up to four
bursts are outstanding. Space is allocated when a record is accepted, but
``WR_PTR`` advances past a record only when every unit of it and of every
earlier record has an OKAY response, and only then is the ``REC`` interrupt
status set. Records are never announced before they are in memory.

A SLVERR or DECERR response stops the writer (EXOKAY counts as success).
``DMA_STATUS.ERROR`` and the ``DMA_ERR`` interrupt status are set, ``WR_PTR``
stays at the last good record, and the failed record, the records behind it
and every later record are dropped and counted until the host clears
``DMA_CTRL.ENABLE``, so records written plus ``REC_DROP`` always equals records
presented. While disabled, records are dropped and counted, but records
already accepted finish and commit. Setting ``ENABLE`` (a write of 1 while it
reads 0) copies ``RD_PTR`` into ``WR_PTR`` and clears ``ERROR`` once no burst
is outstanding, and records are dropped until then. The copy discards every
record not yet read, so a host that keeps them waits for ``DMA_STATUS.IDLE``
after clearing ``ENABLE`` and reads up to ``WR_PTR`` first.

A dump of a channel not enabled in ``CORR_EN``, and an event while
``EVENT_EN`` is clear, is not a record and takes no sequence number. The
writer takes at most one dump every other cycle from the dump queue. Events
are taken first, and correlator and measurement records take turns. Every
event source holds its events until the writer takes them, so while the
memory side holds the writer off, events wait in their own queues and are
lost only as those queues say.
Measurement records wait in the latch until the writer takes them, and they
are then written or dropped like any other record.

Interrupts
----------

``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Status bits
are set by hardware events and cleared by writing 1. A hardware set and a host
clear of the same bit in the same cycle leave the bit set.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``REC``
     - ``WR_PTR`` advances
   * - 1
     - ``DMA_ERR``
     - an error response arrives
   * - 2
     - ``REC_DROP``
     - a record is dropped
   * - 3
     - ``GAP``
     - a gap is marked
   * - 4
     - ``TIME_LOST``
     - a time-lost gap is marked
   * - 5
     - ``DUMP_LOST``
     - a dump is dropped
   * - 6
     - ``STALL``
     - the input stalls
   * - 7
     - ``AGC``
     - an AGC window closes
   * - 8
     - ``ACQ_DONE``
     - an acquisition record is presented
   * - 9
     - ``ACQ_FULL``
     - a job push is refused
   * - 10
     - ``LOSS``
     - a loss or false lock is declared
   * - 11
     - ``RECOVERY``
     - a channel is reacquired, started from its partner or dropped

Registers
---------

All registers are 32 bits at 32-bit aligned addresses, and address bits 1:0
are ignored. Writes honour ``wstrb`` per byte. A read returns its data three
cycles after the address is taken, and a write takes effect in the cycle after
both its address and data are held. Reads of write-only fields return zero. An access to an
unmapped address completes with SLVERR, and a write there has no effect. A
write to a read-only register completes with OKAY and has no effect. A value
taken as another reads back as written, and one stored as another reads back
as stored.
Reads and writes to the same address in the same cycle are ordered write
first. ``C`` marks a command register, ``W1C`` write-one-to-clear.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x53474E31
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version
   * - 0x000C
     - ``STATUS``
     - RO/W1C
     - 0
     - 0 ``TIME_LOST`` (sticky, W1C), 1 ``STALLED`` (set by a stall,
       cleared when the sample index next moves), 2 ``EVENT_DROP`` (sticky,
       W1C, set whenever an event counted in ``EVENT_DROP`` is lost, also
       once the count has saturated)
   * - 0x0010
     - ``SAMPLE_INDEX_LO``
     - RO
     - 0
     - index bits 31:0 of the next sample to be written into a block; the
       read captures bits 47:32
   * - 0x0014
     - ``SAMPLE_INDEX_HI``
     - RO
     - 0
     - bits 47:32 captured by the last ``SAMPLE_INDEX_LO`` read
   * - 0x0018
     - ``GAP_COUNT``
     - RO
     - 0
     - number of markers (saturating)
   * - 0x001C
     - ``GAP_SAMPLES``
     - RO
     - 0
     - sample periods in gaps (saturating)
   * - 0x0020
     - ``DUMP_LOST``
     - RO
     - 0
     - dumps dropped (saturating)
   * - 0x0024
     - ``STALL_LIMIT``
     - RW
     - 64
     - 15:0 processing cycles without a FIFO entry before a stall. 0
       disables the watchdog. A value of at most the processing cycles of
       one sample period is not allowed.
   * - 0x0028
     - ``EVENT_DROP``
     - RO
     - 0
     - 7:0 ``EV_GAP``, ``EV_TIME_LOST`` and ``EV_STALL`` events lost
       because the block sequencer's four-entry event queue was full, 15:8
       ``EV_DUMP_LOST`` events lost because an engine's two-entry queue in
       the collector was full (each saturating)
   * - 0x0100
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt status bits
   * - 0x0104
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enables
   * - 0x0200
     - ``DC_CTRL``
     - RW
     - 0x110
     - 0 L1 enable, 1 L5 enable, 7:4 L1 shift k, 11:8 L5 shift k (a written
       0 is stored as 1)
   * - 0x0204
     - ``BLANK_CTRL``
     - RW
     - 0x010
     - 0 L1 enable, 1 L5 enable, 8:4 R (a written 0 is stored as 1, above
       16 as 16), 23:16 H
   * - 0x0208
     - ``AGC_CTRL``
     - RW
     - 16
     - 4:0 window log2 W (clamped to 4..24)
   * - 0x020C
     - ``AGC_SEQ``
     - RO
     - 0
     - closed windows, wrapping
   * - 0x0210 to 0x0228
     - ``AGC_L1_*``
     - RO
     - 0
     - ``BIN0`` to ``BIN3``, ``SAT``, ``BLANK``, ``POWER`` of the last window
   * - 0x0230 to 0x0248
     - ``AGC_L5_*``
     - RO
     - 0
     - same for L5/E5a
   * - 0x0400
     - ``CMD``
     - C
     - 
     - 5:0 channel, 10:8 opcode (``cmd_op_e``, 6 is ``LOOP``, 7 is
       ``LOCK``); an opcode of 0 or a channel above 59 completes OKAY and
       issues nothing
   * - 0x0404
     - ``CMD_STATUS``
     - RO
     - 0
     - 0 busy
   * - 0x0410
     - ``CODE_CTRL``
     - RW
     - 0
     - 0 source (0 LFSR, 1 memory), 1 BOC, 2 band (0 L1, 1 L5),
       22:16 ``sec_len_m1``
   * - 0x0414
     - ``CODE_LEN``
     - RW
     - 0
     - 13:0 ``len_m1``, 26:16 ``mem_base``
   * - 0x0418
     - ``LFSR1_POLY``
     - RW
     - 0
     - 15:0 taps, 31:16 init
   * - 0x041C
     - ``LFSR1_CTRL``
     - RW
     - 0
     - 3:0 ``stages_m1``, 29:16 ``reload_idx``, 31 ``reload_en``
   * - 0x0420
     - ``LFSR2_POLY``
     - RW
     - 0
     - as ``LFSR1_POLY``
   * - 0x0424
     - ``LFSR2_CTRL``
     - RW
     - 0
     - as ``LFSR1_CTRL``
   * - 0x0428
     - ``SPACING``
     - RW
     - 0
     - 8:0 ``half_narrow``, 24:16 ``half_wide``
   * - 0x0430 to 0x043C
     - ``SEC_CODE0..3``
     - RW
     - 0
     - secondary code bits 31:0 to 127:96
   * - 0x0440
     - ``ARM_TARGET_FRAC``
     - RW
     - 0
     - 15:0 target fraction
   * - 0x0444
     - ``ARM_TARGET_LO``
     - RW
     - 0
     - target index 31:0
   * - 0x0448
     - ``ARM_TARGET_HI``
     - RW
     - 0
     - 15:0 target index 47:32
   * - 0x044C
     - ``ARM_PERIOD_FRAC``
     - RW
     - 0
     - 15:0 period fraction
   * - 0x0450
     - ``ARM_PERIOD_INT``
     - RW
     - 0
     - 23:0 period integer samples
   * - 0x0454
     - ``ARM_EPOCH``
     - RW
     - 0
     - 15:0 epoch count, 22:16 secondary index
   * - 0x0458
     - ``ARM_CARR_RATE``
     - RW
     - 0
     - carrier rate, signed, 2^-32 cycle per sample
   * - 0x045C
     - ``ARM_CODE_RATE``
     - RW
     - 0
     - code rate, 2^-32 chip per sample
   * - 0x0460
     - ``ARM_CODE_OFS``
     - RW
     - 0
     - first-epoch code-rate offset, signed
   * - 0x0470
     - ``UPD_CARR_RATE``
     - RW
     - 0
     - rate update carrier rate
   * - 0x0474
     - ``UPD_CODE_RATE``
     - RW
     - 0
     - rate update code rate
   * - 0x0478
     - ``UPD_EPOCH``
     - RW
     - 0
     - 15:0 epoch tag of the rate update
   * - 0x0480
     - ``OFS_RATE``
     - RW
     - 0
     - code-rate offset, signed
   * - 0x0484
     - ``OFS_EPOCH``
     - RW
     - 0
     - 15:0 epoch tag of the offset
   * - 0x0490
     - ``LOOP_CTRL``
     - RW
     - 0x100
     - 0 enable, 1 pilot, 2 edge valid, 6:4 profile, 12:8 ``coh_len`` (a
       written 0 is stored as 1, above 20 as 20)
   * - 0x0494
     - ``LOOP_EDGE``
     - RW
     - 0
     - 15:0 edge epoch, the epoch count of an epoch that starts a coherent
       interval
   * - 0x0500 + 4ch
     - ``CH_STATE``
     - RO
     - 0
     - 7:0 tag, 8 run (armed or running), for channels 0 to 59
   * - 0x0600 to 0x0618
     - ``PROF_K1``, ``PROF_K2``, ``PROF_K3``, ``PROF_KF``, ``PROF_KFA``,
       ``PROF_KD1``, ``PROF_KD2``
     - RW
     - 0
     - 15:0 mantissa, 20:16 shift of one loop coefficient
   * - 0x061C
     - ``PROF_FREQ_TH``
     - RW
     - 0
     - 15:0 ``F_TH``, 31:16 ``F_DROP``
   * - 0x0620
     - ``PROF_PHASE_TH``
     - RW
     - 0
     - 15:0 ``P_TH``, 23:16 ``LCNT``, 27:24 ``SM``
   * - 0x0624
     - ``PROF_CMD``
     - C
     - 
     - 2:0 profile; copies the nine profile staging registers into it
   * - 0x0628
     - ``TLP_AID_L1``
     - RW
     - 0x2A8E4C
     - 25:0 L1/E1 aiding factor, 2^-32 chip per carrier cycle (2^32 / 1540)
   * - 0x062C
     - ``TLP_AID_L5``
     - RW
     - 0x239E0D6
     - 25:0 L5/E5a aiding factor (2^32 / 115)
   * - 0x0800
     - ``CODE_ADDR``
     - RW
     - 0
     - 10:0 code RAM word address
   * - 0x0804
     - ``CODE_DATA_LO``
     - RW
     - 0
     - bits 31:0 of the word to write
   * - 0x0808
     - ``CODE_DATA_HI``
     - C
     - 0
     - bits 63:32; the write stores ``{HI, LO}`` at ``CODE_ADDR`` and
       increments ``CODE_ADDR``, and its response follows the RAM write
   * - 0x0900
     - ``DMA_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``EVENT_EN`` (event records)
   * - 0x0904
     - ``DMA_STATUS``
     - RO
     - 0x2
     - 0 ``ERROR``, 1 ``IDLE`` (nothing outstanding), 3:2 the error response
       that stopped the writer
   * - 0x0908
     - ``RING_BASE_LO``
     - RW
     - 0
     - 31:5 base address bits 31:5
   * - 0x090C
     - ``RING_BASE_HI``
     - RW
     - 0
     - 7:0 base address bits 39:32
   * - 0x0910
     - ``RING_SIZE_LOG2``
     - RW
     - 12
     - 4:0 log2 of the ring size in bytes (clamped to 6..30)
   * - 0x0914
     - ``RD_PTR``
     - RW
     - 0
     - host read offset, bits 4:0 ignored
   * - 0x0918
     - ``WR_PTR``
     - RO
     - 0
     - committed write offset
   * - 0x091C
     - ``REC_DROP``
     - RO
     - 0
     - records dropped (saturating)
   * - 0x0920
     - ``CORR_EN_LO``
     - RW
     - 0
     - correlator records for channels 31:0
   * - 0x0924
     - ``CORR_EN_HI``
     - RW
     - 0
     - 27:0 correlator records for channels 59:32
   * - 0x0A00
     - ``MEAS_CTRL``
     - RW
     - 0
     - 0 ``PERIODIC``
   * - 0x0A04
     - ``MEAS_PERIOD``
     - RW
     - 6138000
     - 31:0 period of the periodic epoch in samples (below 384 taken as 384)
   * - 0x0A08
     - ``MEAS_INDEX_LO``
     - RW
     - 0
     - staged index bits 31:0
   * - 0x0A0C
     - ``MEAS_INDEX_HI``
     - RW
     - 0
     - 15:0 staged index bits 47:32
   * - 0x0A10
     - ``MEAS_CMD``
     - C
     - 
     - 0 ``LOAD`` (the staged index becomes the next periodic index),
       1 ``ONESHOT`` (arms a one-shot epoch at the staged index)
   * - 0x0A14
     - ``MEAS_STATUS``
     - RO
     - 0
     - 0 one-shot pending, 1 periodic epoch armed, 31:16 set number of the
       last marked epoch
   * - 0x0A18
     - ``MEAS_OVERRUN``
     - RO
     - 0
     - sets dropped because both banks were held (saturating)
   * - 0x0C00
     - ``ACQ_CTRL``
     - RW
     - 0x00000500
     - 0 ``ENABLE`` (resampler, ring and jobs), 11:8 ``RS_SHIFT`` (0 to 12)
   * - 0x0C04
     - ``ACQ_IF``
     - RW
     - 0
     - L1/E1 IF, signed carrier rate in 2^-32 cycle per sample
   * - 0x0C08
     - ``ACQ_RS_RATE``
     - RW
     - 0x11155667
     - resampler rate, 2^-32 resampled sample per sample (at least 2^28)
   * - 0x0C0C
     - ``ACQ_RS_PERIOD``
     - RW
     - 0x0EFC4000
     - resampled sample length in 2^-24 sample periods
   * - 0x0C10
     - ``ACQ_STATUS``
     - RO/W1C
     - 0
     - 3:0 queued jobs, 4 ``BUSY`` (a job waits for samples or runs),
       5 ``FROZEN``, 6 ``FULL`` (sticky, W1C, a push was refused),
       31:16 capture number
   * - 0x0C14
     - ``ACQ_UNBROKEN``
     - RO
     - 0
     - 16:0 unbroken count of the ring
   * - 0x0C18
     - ``ACQ_PUSH_DROP``
     - RO
     - 0
     - pushes refused (saturating)
   * - 0x0C1C
     - ``ACQ_JOBS_DONE``
     - RO
     - 0
     - acquisition records presented (wrapping)
   * - 0x0C20
     - ``ACQ_REQ_LO``
     - RO
     - 0
     - waiting narrow requests, channels 31:0
   * - 0x0C24
     - ``ACQ_REQ_HI``
     - RO
     - 0
     - 27:0 waiting narrow requests, channels 59:32
   * - 0x0C40
     - ``JOB_CODE``
     - RW
     - 0
     - 0 source (0 LFSR, 1 memory), 1 BOC, 15:2 ``len_m1``, 26:16
       ``mem_base``
   * - 0x0C44, 0x0C4C
     - ``JOB_LFSR1_A``, ``JOB_LFSR2_A``
     - RW
     - 0
     - 15:0 taps, 31:16 initial state
   * - 0x0C48, 0x0C50
     - ``JOB_LFSR1_B``, ``JOB_LFSR2_B``
     - RW
     - 0
     - 3:0 ``stages_m1``, 4 ``reload_en``, 21:8 ``reload_idx``
   * - 0x0C54
     - ``JOB_CODE_RATE``
     - RW
     - 0
     - replica rate, 2^-32 chip per resampled sample (0x3FF00000 for C/A)
   * - 0x0C58
     - ``JOB_SHAPE``
     - RW
     - 0
     - 7:0 job identifier, 8 ``reuse``, 9 N is 16,384, 14:10 K, 22:16
       bin count, 28:24 ``excl`` (W)
   * - 0x0C5C
     - ``JOB_SCALE``
     - RW
     - 0
     - 3:0 ``prod_shift``, 12:8 ``pwr_shift``
   * - 0x0C60
     - ``JOB_CENTER``
     - RW
     - 0
     - centre Doppler, signed, 2^-32 cycle per sample
   * - 0x0C64
     - ``JOB_STEP``
     - RW
     - 0
     - bin step, signed, 2^-32 cycle per sample
   * - 0x0C68
     - ``JOB_WINDOW``
     - RW
     - 0
     - 13:0 ``win_start``, 30:16 ``win_len`` (0 for every lag)
   * - 0x0C6C
     - ``JOB_THRESH``
     - RW
     - 0
     - 15:0 ``th_noise`` (2^-4), 31:16 ``th_second`` (2^-8)
   * - 0x0C70
     - ``JOB_ARM``
     - RW
     - 0
     - 0 ``arm_en``, 7:1 secondary index, 13:8 channel, 31:16 epoch count
   * - 0x0C74
     - ``JOB_CODE_RATE0``
     - RW
     - 0
     - code rate of the arm at zero Doppler, 2^-32 chip per sample
   * - 0x0C78
     - ``JOB_PERIOD0_LO``
     - RW
     - 0
     - bits 31:0 of ``period0`` (24.16)
   * - 0x0C7C
     - ``JOB_PERIOD0_HI``
     - RW
     - 0
     - 7:0 bits 39:32 of ``period0``
   * - 0x0C80
     - ``JOB_PER_AID``
     - RW
     - 0
     - ``per_aid``
   * - 0x0C84
     - ``JOB_PUSH``
     - C
     - 0
     - writing 1 to bit 0 pushes the staged job
   * - 0x0CC0 + 4i
     - ``ACQ_RESULT0`` to ``ACQ_RESULT15``
     - RO
     - 0
     - word i/2 of the last acquisition record, bits 31:0 for even i and
       63:32 for odd i
   * - 0x0E00
     - ``REC_CTRL``
     - RW
     - 0
     - 0 ``ENABLE`` (autonomous recovery), 7:4 ``max_narrow``, 11:8
       ``max_warm``
   * - 0x0E04
     - ``LOCK_STALL``
     - RW
     - 0
     - 31:0 cycles of stall before every lock flag clears (0 never)
   * - 0x0E08
     - ``LOCK_DROP``
     - RO
     - 0
     - reports and actions dropped by the lock monitor (saturating)
   * - 0x0E0C
     - ``REC_EVENT_DROP``
     - RO
     - 0
     - sequencer events dropped (saturating)
   * - 0x0E10
     - ``LOCK_CFG``
     - RW
     - 0
     - staging of ``LOCK``: 0 ``rec_en``, 1 ``boc``, 2 ``xc_weak``, 3
       ``pilot``, 5:4 profile, 6 template, 7 ``start`` (partner start), 12:8
       ``bit_len``, 21:16 partner, 22 partner valid, 26:24 epoch ratio R
   * - 0x0E14
     - ``LOCK_CODE_OFS``
     - RW
     - 0
     - staging of ``LOCK``: signed code-rate offset of partner arms
   * - 0x0E20
     - ``LPROF_CN0``
     - RW
     - 0
     - 4:0 ``nw_m``, 15:8 ``nw_k``, 23:16 ``cn0_bias``, 31:24 ``pli_th``
   * - 0x0E24
     - ``LPROF_OUT``
     - RW
     - 0
     - 5:0 ``out_w``, 11:8 ``out_n``, 15:12 ``nf_k``, 31:16 ``out_th``
   * - 0x0E28
     - ``LPROF_HOLD``
     - RW
     - 0
     - 7:0 ``hold_max``, 13:8 ``bs_min``, 21:16 ``bs_gap``
   * - 0x0E2C
     - ``LPROF_SLIP``
     - RW
     - 0
     - 15:0 ``slip_th`` (2^-16 cycle)
   * - 0x0E30
     - ``LPROF_SP``
     - RW
     - 0
     - 5:0 ``sp_w``, 13:8 ``sp_n``
   * - 0x0E34
     - ``LPROF_SLEW``
     - RW
     - 0
     - re-center code-rate offset ``slew``, 2^-32 chip per sample
   * - 0x0E38
     - ``LPROF_CMD``
     - C
     -
     - 1:0 profile; copies the six profile staging registers into it
   * - 0x0E40
     - ``XC_CTRL``
     - RW
     - 0x1804_1C20
     - 5:0 ``XC_LEN`` (0 or above 32 taken as 32), 13:8 ``XC_HI``, 21:16
       ``XC_LO``, 31:24 ``XC_WINDOWS`` (0 taken as 1)
   * - 0x0E44
     - ``XC_GAP``
     - RW
     - 0
     - 7:0 C/N0 gap in 0.25 dB-Hz
   * - 0x0E48
     - ``XC_TOL``
     - RW
     - 0
     - 31:0 Doppler tolerance, 2^-32 cycle per sample
   * - 0x0E4C
     - ``XC_MOD``
     - RW
     - 0
     - 31:0 Doppler modulus (0 for none)
   * - 0x0E50
     - ``XC_INV``
     - RW
     - 0
     - ``2^32 / XC_MOD``, rounded down
   * - 0x0E54
     - ``XC_BIT``
     - RW
     - 1227600
     - 31:0 sample periods per data bit
   * - 0x0E58, 0x0E5C
     - ``XC_TABLE_L1_A``, ``XC_TABLE_L1_B``
     - RW
     - 0
     - L1/E1 strong entries 0 to 3 and 4 to 7, one per byte: 5:0 channel,
       7 valid; a write clears the histories of the entries it writes
   * - 0x0E60, 0x0E64
     - ``XC_TABLE_L5_A``, ``XC_TABLE_L5_B``
     - RW
     - 0
     - the same for L5/E5a
   * - 0x0E80
     - ``REC_L5_IF``
     - RW
     - 0
     - L5/E5a IF, signed carrier rate
   * - 0x0E84
     - ``REC_L5_CODE_RATE0``
     - RW
     - 0x2AAA_AAAB
     - L5/E5a code rate at zero Doppler
   * - 0x0E88
     - ``REC_L5_PERIOD0_LO``
     - RW
     - 0xEFC4_0000
     - bits 31:0 of the L5/E5a code period at zero Doppler (24.16)
   * - 0x0E8C
     - ``REC_L5_PERIOD0_HI``
     - RW
     - 0
     - 7:0 bits 39:32 of that period
   * - 0x0E90
     - ``REC_L5_PER_AID``
     - RW
     - 0
     - period change per unit of L5/E5a Doppler, as ``per_aid``
   * - 0x0EA0
     - ``TMPL_SHAPE``
     - RW
     - 0
     - 7:0 job identifier, 9 N is 16,384, 14:10 K, 22:16 bin count, 28:24
       ``excl``
   * - 0x0EA4
     - ``TMPL_WARM``
     - RW
     - 0
     - 6:0 bin count of warm searches
   * - 0x0EA8
     - ``TMPL_SCALE``
     - RW
     - 0
     - 3:0 ``prod_shift``, 12:8 ``pwr_shift``
   * - 0x0EAC
     - ``TMPL_STEP``
     - RW
     - 0
     - bin step, signed
   * - 0x0EB0
     - ``TMPL_THRESH``
     - RW
     - 0
     - 15:0 ``th_noise``, 31:16 ``th_second``
   * - 0x0EB4
     - ``TMPL_CODE_RATE``
     - RW
     - 0
     - replica rate
   * - 0x0EB8
     - ``TMPL_CODE_RATE0``
     - RW
     - 0
     - arm code rate at zero Doppler
   * - 0x0EBC, 0x0EC0
     - ``TMPL_PERIOD0_LO``, ``TMPL_PERIOD0_HI``
     - RW
     - 0
     - ``period0`` bits 31:0 and 39:32
   * - 0x0EC4
     - ``TMPL_PER_AID``
     - RW
     - 0
     - ``per_aid``
   * - 0x0EC8
     - ``TMPL_CMD``
     - C
     -
     - 0 template; copies the ten template staging registers into it
   * - 0x0ED0, 0x0ED4
     - ``REC_REQ_LO``, ``REC_REQ_HI``
     - RO
     - 0
     - waiting requeue requests, channels 31:0 and 59:32
   * - 0x0ED8, 0x0EDC
     - ``REC_WAIT_LO``, ``REC_WAIT_HI``
     - RO
     - 0
     - channels waiting for a narrow result, 31:0 and 59:32
   * - 0x0F00 + 4ch
     - ``LOCK_STATE``
     - RO
     - 0
     - register-array entry of channel ch: 7:0 tag, 8 C/N0 valid, 23:16
       C/N0, 31:24 flags


Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - any register write while a command or a code RAM word is pending
     - The write is not accepted (``awready`` and ``wready`` stay low) until
       the pending command or word is taken. Nothing is lost.
   * - staging write while its command is pending
     - The ``CMD`` write copies the staging registers, so the pending command
       is unchanged and the write prepares the next command.
   * - host and sequencer command to one channel in one cycle
     - The host command goes first. The sequencer command follows and is
       discarded if the host command changed the tag.
   * - two rate updates before the tagged epoch
     - The later one replaces the earlier.
   * - rate update and code offset for one epoch, same cycle or not
     - Both apply, to separate fields.
   * - ASSIGN or STOP while a dump of the channel is in flight
     - The dump is delivered with its old tag.
   * - engine read and command write to one engine in one cycle
     - The read goes first, the write the next cycle.
   * - code RAM host write and engine read of one word
     - Engines read at fixed cycles of each slot and host writes take the
       other cycles, so no write is lost. A channel reading the word in the
       same slot may see the old or the new word; the order is free, and the
       host must stop the channels using a region before rewriting it.
   * - W1C of an interrupt bit and a new event in the same cycle
     - The bit stays set.
   * - ``RD_PTR`` write while records are being written
     - Free space is recomputed from the new pointer in the next cycle.
   * - ``SAMPLE_INDEX_LO`` then ``SAMPLE_INDEX_HI``
     - The pair is consistent because the low read captures the high half.
   * - AXI4-Lite read and write in the same cycle
     - Both are accepted; the write updates state before the read is sampled
       when the addresses are equal.
   * - ``LOOP`` command while a dump of the channel is in the loop processor
     - The settings apply from the first dump that has not started, which
       reinitializes or realigns the channel. The dump in progress uses the old
       settings. A dump has started once it is taken from the dump queue.
   * - ``PROF_CMD`` to a profile in use
     - A dump being processed may use the old or the new coefficients (the
       order is free); every later dump uses the new ones.
   * - rate update from the loop processor and a host ``RATE`` or ``ARM`` to the
       same channel in one cycle
     - The host command goes first. An ARM changes the tag, so the loop
       update that follows is discarded.
   * - ``MEAS_CMD.LOAD`` while a periodic epoch is armed
     - The new index replaces the armed one unless the sequencer has already
       marked it, in which case the new index is armed after that epoch.
   * - ``MEAS_CMD.ONESHOT`` while a one-shot is pending
     - The new index replaces the pending one.
   * - ``MEAS_CTRL.PERIODIC`` cleared while a periodic epoch is armed
     - The armed epoch is still marked and recorded, and its index advances.
       No further periodic epoch is armed.
   * - ``JOB_PUSH`` with the job queue full
     - The push is refused and counted in ``ACQ_PUSH_DROP``, ``ACQ_STATUS.FULL``
       and the ``ACQ_FULL`` interrupt status are set, and the staging
       registers keep their values.
   * - job staging write while jobs are queued or running
     - No effect on them, because the push copies the staging registers.
   * - narrow request for a channel whose request still waits
     - The new request replaces the old one.
   * - narrow request and ``JOB_PUSH`` in the same cycle
     - Both are taken. When both wait as the engine becomes free, the source
       not taken last goes first (a request after reset), and a stale request
       that is dropped counts as a turn of the requests.
   * - host ASSIGN, ARM or STOP and narrow request for one channel in the same
       cycle
     - The command clears the channel's request bit, so the request is lost.
   * - ASSIGN, ARM or STOP of a channel whose arming job runs
     - The job's tag no longer matches, so no arm is sent and the record
       carries ``STALE``.
   * - ``ACQ_IF``, ``ACQ_RS_RATE``, ``ACQ_RS_PERIOD`` or ``RS_SHIFT`` written
       while the ring records
     - The new values apply from the next word. The host clears ``ENABLE``
       first, so no capture mixes two settings.
   * - code RAM host write while a job reads a memory code
     - Acquisition reads take free cycles after host writes. A job may see the
       old or the new word (the order is free).
   * - reads of ``ACQ_RESULT0`` to ``ACQ_RESULT15`` while a job ends
     - The registers change together when the record is presented, so a
       sequence of reads may mix two results. ``ACQ_JOBS_DONE`` read before
       and after shows it.
   * - action for a channel whose request of the same kind still waits
     - The new request replaces the old one, with the new tag.
   * - host ``ASSIGN``, ``ARM`` or ``STOP`` and a lock action for one channel
       in the same cycle
     - The command clears the channel's requests first, and the action's
       request is raised after it with the old tag, so it is dropped as stale
       when taken.
   * - sequencer command and host command to one channel in one cycle
     - The host command goes first. The sequencer command is discarded if the
       tag changed, and its request is dropped with no event.
   * - acquisition arm and sequencer command in the same cycle
     - The acquisition arm goes to the arbiter first.
   * - host reassign while a narrow job of the channel runs
     - The job's record carries ``STALE``, no arm is sent, and the sequencer
       no longer waits for it.
   * - ``LOCK`` command while a report of the channel is processed
     - The report in progress uses the old settings.
   * - ``LPROF_CMD`` or ``TMPL_CMD`` to a profile or template in use
     - A report or request being processed may use the old or the new
       values (the order is free); every later one uses the new values.
   * - ``LOOP`` command and a held edge of one channel
     - The ``LOOP`` command discards the edge.
   * - ``XC_TABLE_*`` write while a bit event is processed
     - The event in progress uses the old entries; the written entries'
       histories restart.
   * - stall clear and the end of a report's processing in the same cycle
     - The report's entry is written first and the stall clear applies to it.
