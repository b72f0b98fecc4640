Seine-GNSS architecture
=======================

Seine-GNSS is the baseband of a dual-band receiver. It takes two complex 4-bit
sample streams, L1/E1 and L5/E5a, at 61.38 MSa/s and runs 60 tracking
channels and one FFT acquisition engine on a 368.28 MHz processing clock, six
cycles per sample. Everything after the write side of the sample FIFO runs in
the processing clock domain, both AXI ports included. The port-level behaviour
is specified in the interface specification and the unit boundaries in the
microarchitecture note. This note records the design decisions behind them.

Clock domains and reset
-----------------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - reset
     - contents
   * - sample
     - ``i_fe_clk``, 61.38 MHz
     - ``i_fe_rst_n``
     - input registers, drop counter, FIFO write side
   * - processing
     - ``i_clk``, 368.28 MHz
     - ``i_rst_n``
     - everything else

We treat the clocks as asynchronous although they are nominally locked at 6:1.
The FIFO reset handshake makes a reset of either side, however short, empty the
FIFO on both sides without replaying an entry. The 48-bit sample index lives in
the processing domain, so a sample-domain reset alone opens a gap of unknown
length (time-lost) but never rewinds the index that arm targets and
measurement epochs are expressed in.

Samples, blocks and slots
-------------------------

We never close a block early. At exactly six cycles per sample a short block
could never be made up, and one overflow would settle into a permanent loss of
about three quarters of the samples. A gap is instead a marker inside a
64-sample block that carries the number of missing sample periods. A second gap
in the same block merges into the first, and after any gap the sequencer
discards arriving samples while a complete block waits unstarted. A slow
processing clock therefore loses samples at the rate of the clock error. A gap
of FIFO drops alone discards nothing, and at exactly six cycles a sample the
lag it leaves is not made up, but a single transient loses nothing after it.

The gap count is kept at full width. Only a count up to 255 can be advanced
exactly by the channels, so a merged count above that marks the block
time-lost, like a saturated FIFO drop count or a restart. A processing-domain
watchdog also marks time-lost when no sample arrives for ``STALL_LIMIT``
cycles, because a stopped sample clock cannot count its own drops.

Ten engines serve six channels each in 64-cycle slots, so a 64-sample block
takes exactly 384 cycles. The engines run in lock step and the block buffer
broadcasts one sample per cycle to all of them. A channel's context is read
ahead during the previous slot and written back after its slot, so a swap costs
no cycle. The six contexts of an engine sit in one register-file macro as 16
words of 64 bits a channel, and the prep stage takes each word in the cycle it
arrives, so only the running slot's state is held in flops. The five command
groups share one macro-backed row per channel, written one group at a time
under the write mask and read whole in the read-ahead cycle, so a command is
never seen half written.

Channels
--------

At a marker every channel advances over the gap by the count times its rates,
with a pipelined multiply for the carrier and code phase and an LFSR stepper in
the read-ahead window for the chips. NCO phase therefore stays equal to the sum
of the commanded rates over every sample period, the dropped samples reach no
channel, and every dump spanning them is flagged with the count. The code rate
ceiling of 0.17 chip per sample bounds the stepper to about 56 chips in the
64-cycle window and keeps a slot within two 64-chip code RAM words.

The code generator leads at the very-early tap and the other taps are delayed
copies from the chip history, so taps up to two chips apart need no second
generator. The noise correlator multiplies the prompt replica by a fixed
chip-rate sequence, so it correlates with no ranging code.

A channel starts by arming at a sample index and epoch count, so acquisition
handoffs, L5/E5a partner handoffs and host starts all use one mechanism that
does not depend on when the command lands. Re-centering uses a separate
one-epoch code offset with its own epoch tag, so a loop update in the same
epoch never overwrites it.

Commands and ownership
----------------------

The command arbiter is the single writer of the engine command RAMs, with
fixed priority host, sequencer, loop processor. Every assign, start and stop
increments the channel's 8-bit generation tag. Dumps, loop reports, sequencer
requests, acquisition jobs, arms, snapshots and records carry the tag they
belong to, and a sequencer or loop command with a stale tag is discarded. The
loop processor and lock monitor reinitialize a channel when a dump arrives with
a new tag, so no coherent sum, bit sync or loop mode survives a reassignment.

Tracking loops
--------------

The loop processor takes the dumps in queue order, one at a time, through a
fixed schedule of about 80 cycles on a shared pipelined multiplier, a split
56-bit adder and one pipelined CORDIC, so it stays well inside its budget of
256 cycles per dump. It sums dumps coherently over 1 to 20 epochs aligned to
the edge epoch the host gives, computes Costas or four-quadrant PLL, cross-dot
FLL and normalized early-minus-late DLL discriminators, and runs second- or
third-order PLL and first- or second-order DLL filters with carrier aiding and
the FLL to PLL pull-in sequence. Per-channel loop state sits in a RAM. The
arithmetic is fixed to the bit in the interface specification, so the model
can predict every rate update.

We tag each update for epoch e + 2. The dump of epoch e is made at the first
sample of epoch e + 1, so e + 2 is the first epoch an update can reach on time,
and a late update would make the next dump skip its discriminators.

The loop processor takes the channel's arm rates and band by watching the
arbiter's command RAM writes, so the host never writes them twice. A ``LOOP``
command that only changes the edge or the coherent length realigns the
interval and keeps the filter state, so setting the edge after bit sync does
not throw away the frequency found by the FLL.

Measurements
------------

The measurement latch arms the block sequencer with one target index at a
time, the earlier of the next periodic epoch and a pending one-shot, so all
sixty channels snapshot at the same sample. The ten engines present their
snapshots together, six times a block, and the latch writes them one per cycle
into one bank of a double-buffered RAM, with a copy of the mode array taken at
the first snapshot of the set. Records wait in the latch until the writer takes
them, so a slow ring shows as an overrun of a later epoch and never as a set
with missing channels.

Lock monitoring and recovery
----------------------------

The lock monitor takes the loop reports in order and processes each one
completely through a fixed schedule, with its per-channel state in a RAM. It
decides from power alone whether a channel has lost its signal, because that
works before bit sync and in any loop mode. The prompt power of a window of
reports is compared with a smoothed noise-correlator floor, and a loss needs
several low windows in a row, so the latency is bounded by the window length
and does not grow with the C/N0 the channel had before the outage. After any
start the test is held off until prompt power exceeds both wide taps or a
programmable number of windows has passed, which keeps a partner handoff that
starts most of a chip late alive while its code loop pulls in.

* C/N0 is the narrowband-wideband power ratio over bit-aligned intervals,
  taken once bit or secondary sync is known. The ratio comes from the linear
  CORDIC after both terms are brought to one bit length, and the logarithm
  from the bit length and a 64-entry table, so no divider is needed.
* Bit sync uses a transition histogram whose maximum and runner-up are kept
  as bins increment. Secondary sync tries one code rotation per cycle and
  corrects the engine's index through the one-epoch offset command, which
  carries an index for the epoch it is active in.
* Each entry of the register array keeps the generation tag it was computed
  under, and the measurement latch writes an entry with a stale tag as no
  lock. After a long input stall every lock flag is cleared and the
  sequencer gets a loss for every channel that had code lock.
* Cross-correlation false lock is tested against a table of up to eight
  strong channels per band. Almanac pages are common to all GPS satellites
  for up to about 600 bits, so a data channel is declared false only after
  its bit signs agree with a strong channel's in 24 consecutive 32-bit
  windows by default, with bits compared only when their ends lie within half
  a bit. Pilot channels are not tested, because after secondary removal their
  signs carry no information about the source.
* BOC side-peak lock is caught by counting reports where a wide tap has more
  power than the prompt, and corrected by a half-chip slew through the
  one-epoch code offset, which loop updates never touch.

The recovery sequencer keeps one 60-bit request map per kind of action, each
bit with the tag of the report that raised it, so no request is lost and a
stale one is dropped when taken. Its own stops and arms change the tag like
the host's, and it knows whether a command was applied because it sees the
channel's tag in the cycle the arbiter takes the command. Requeues stop the
channel and ask the acquisition engine for a narrow search around the last
Doppler, widen to a warm search after a number of failures and finally drop
the channel. L5/E5a channels restart from their L1/E1 partner instead, from
the partner's last dump index, its Doppler scaled by 115/154 and a
host-written code offset.

Acquisition
-----------

The L1/E1 acquisition engine resamples the conditioned L1 stream to 4.096
MSa/s into a 65,536-sample capture ring that records while no job runs. One
radix-2^2 single-path delay-feedback FFT of up to 16,384 points is shared by
the forward and inverse transforms. Jobs run on the newest unbroken samples,
so a 21-bin, 10 ms GPS C/A search is timed from the job push.

* The ring keeps a capture number and a count of unbroken samples. A job
  freezes it. A job that finds the ring frozen by the previous job with
  enough samples runs on the same data, which is how reuse jobs share one
  capture. Otherwise the ring records again from a fresh start, and the job
  waits for its samples.
* The FFT stages advance only on valid samples, and the registers between
  them always move. A frame's output therefore leaves the pipeline while the
  next frame enters. The job streams the replica, then forward and inverse
  frames in the order F0 F1 I0 F2 I1 over all bins, and a flush frame at the
  end. The forward frames of the next bin keep the pipeline busy while the
  last inverse frames of a bin drain.
* An inverse frame starts only when its reorder bank is complete, which costs
  one pipeline depth before the first and the last inverse frame of a job. The
  frame after a bin's first inverse frame waits until the previous bin's
  window has been scanned, so the scan never meets the accumulator's
  read-modify-write.
* The accumulator is a one-port RAM of double-width words holding lags l and
  l + N/2, which are neighbours in the bit-reversed output order, so one read
  and one write serve two lags. The peak search reads the window in natural lag
  order after the bin's last frame, one lag a cycle, and keeps the second peak
  and the noise outside the exclusion zone in one pass.

Records and DMA
---------------

Records leave through a 64-bit AXI4 master into a power-of-two ring in system
memory. The writer allocates ring space when it accepts a record but publishes
the record through ``WR_PTR`` and the interrupt only after every burst of that
record and of all earlier records has an OKAY response. A host that reads up to
``WR_PTR`` therefore never sees a slot that is still in flight, and a record
whose write failed is never announced.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - budget
     - basis
   * - cycle
     - 2,715 ps
     - one 32-bit add per stage, every multiplier pipelined
   * - engines
     - 6 x 64 cycles per 64-sample block
     - context read ahead and written behind
   * - dumps
     - at most 60 per block
     - one epoch per channel per block
   * - code RAM
     - 20 engine reads per 64 cycles
     - two words per channel per slot
   * - loop processor
     - 256 cycles per dump
     - 60 dumps in 15,360 cycles
   * - DMA
     - about 3.8 MB/s of correlator records at 60 channels and 1 kHz
     - 64-byte records on a 64-bit bus at 368 MHz
