Design review
=============

The architecture was reviewed before any RTL was written. The review worked
concrete cases through the plan (ordinary operation, limits, errors and mode
changes, and the budgets) and kept only faults that it could show with a
failing case. Each fault below gives that case, its severity, the fix taken
into the architecture and the test that covers it.

The acquisition engine was reviewed again when it was specified in detail.
DR-21 was found while its frame schedule was designed. DR-22 to DR-35 come
from a review that read only the requirements, the architecture note and the
interface specification, worked cases through the ring rules, the schedule,
the fixed-point ranges and the arm arithmetic, and recomputed the C/A search
budget (about 1,733,000 cycles).

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 30 12

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-01
     - One FIFO overflow at an exact 6:1 clock ratio closes a block early at
       about 16 samples. The 48 missing positions can never be made up, the
       backlog causes the next drop, and delivery settles near 25% of the
       samples.
     - high
     - A block always holds 64 arrived samples. A gap is a marker (offset and
       count) inside the block, a second gap merges into the first, and after
       a gap arriving samples are discarded while a complete block waits
       unstarted.
     - ``test-top_overflow`` (one transient, then no loss), ``test-top_slow_clock`` (2,000 ppm slow), ``test-block_seq``; ``test-top_slow_clock_10ppm`` (10 ppm slow, run outside the default
       suite)
   * - DR-02
     - A 12-sample drop while the NCOs advance only over processed samples.
       L5/E5a replicas fall 2 chips behind and lose lock, C/A falls 0.2 chip
       behind with a biased and unflagged measurement, and every carrier
       slips.
     - high
     - At the marker the carrier phase gains count times rate through a
       multiply, and the code phase gains the same, with the LFSRs stepped
       forward during the read-ahead.
     - ``test-engine`` (gaps of 1, 9, 12, 16 and 255 samples on LFSR and
       memory codes, an epoch inside a gap, ``rate_max``), ``test-top_gaps``
   * - DR-03
     - A sample-domain reset alone returns the write pointer to 0, the read
       side replays 11 old entries, and a sample index restarted at 0 stalls
       measurement epochs and arm targets for seconds. A 2-cycle processing
       reset can also be missed by the sample side.
     - high
     - The FIFO has a reset handshake with stretched, synchronized requests,
       and the read side sees it empty until the sample side acknowledges.
       The sample index lives in the processing domain, and the first entry
       after a sample-domain reset carries a restart bit (time-lost gap).
     - ``test-cdc_fifo``, ``test-top_reset_sample``, ``test-top_reset_proc``, ``test-top_reset_pulse`` (one-cycle processing
       reset)
   * - DR-04
     - The host reassigns a channel while a stale dump still causes a requeue,
       or while a narrow job for the old PRN runs. The request, job and arm
       pass the tag check under the new tag and arm the old satellite's epoch
       on the new PRN. A restart by the sequencer keeps the tag, so old bit
       sync and loop mode survive.
     - high
     - Requests, jobs and arms carry the tag of the report that caused them
       and are dropped when stale. Sequencer stops and starts increment the
       tag, and the loop processor and lock monitor reinitialize a channel
       when its tag changes.
     - Engine and arbiter part: ``test-engine`` (``reassign``,
       ``lost_retag``), ``test-top_reassign``, ``test-top_stop``.
       Sequencer and job part: ``test-lock_recovery`` (host clear racing a
       pending requeue and a waiting job, stale requests),
       ``test-top_lock_race``; lock monitor reinitialization:
       ``test-lock_mon`` (``reinit``)
   * - DR-05
     - A 4-bit tag wraps within 8 us of host commands, well inside the 42 us
       dump window and a 20-epoch coherent sum, so an old update is accepted.
     - low
     - The tag is 8 bits wide, and a tag change reinitializes the channel
       (DR-04).
     - ``test-engine`` (``mixed`` cases reassign channels with dumps in
       flight); the storm at the top level is not built yet
   * - DR-06
     - An E5a-Q channel restarted from its partner starts its secondary index
       at 0. Every dump carries a wrong sign pattern, the pilot PLL and long
       coherent sums fail, and the channel cycles through requeue and drop.
       E1-C and L5-Q behave the same way.
     - high
     - The arm carries the secondary index, derived for partner handoffs from
       the partner's epoch count since its edge. The lock monitor runs
       secondary sync, one rotation per cycle, and sends an epoch-tagged
       correction. Pilot atan2 and long sums wait for sync.
     - Arm part: ``test-engine`` (``arm``, ``secondary``, ``sec_set``).
       Secondary sync: ``test-lock_mon`` (``secsync``, codes of 4, 20, 25
       and 100). Partner arm: ``test-lock_recovery``,
       ``test-top_lock_partner``
   * - DR-07
     - A genuine PRN 20 dB below a strong one at the same Doppler. TLM and HOW
       words are common to all GPS satellites, so 29 or more bits agree in a
       row once per subframe and the weak channel is dropped as a
       cross-correlation.
     - high
     - Agreement is required in three disjoint 32-bit windows in a row
       (24 by default after DR-16).
     - ``test-lock_mon`` (``xcorr_genuine``, ``xcorr_same``),
       ``test-top_lock_xcorr`` (shortened windows)
   * - DR-08
     - A false lock W on a strong signal S. Each bit of W ends up to 1 ms
       before the matching bit of S, so W is compared against S shifted by one
       bit, agrees about 16 times in 32, and the false lock is never found.
     - medium
     - Stored bit signs keep the sample index of their bit end, and two bits
       are compared only when their ends lie within half a bit.
     - ``test-lock_mon`` (``xcorr_offset``, ``xcorr_lead``)
   * - DR-09
     - A BOC side peak is found at dump n. The loop update tagged n+1 and the
       re-centring offset from the sequencer go into the same pending slot,
       so one of them is lost. Either the NCO is no longer the sum of the
       commanded rates or the side-peak lock stays.
     - medium
     - A separate one-epoch code offset with its own epoch tag, never touched
       by loop updates. The slewed epoch is flagged to the loop processor.
     - ``test-engine`` (``rate_offset``: offset and rate update in one
       epoch, in one cycle and in different cycles), ``test-lock_boc``
       (200 trials), ``test-top_lock_boc``
   * - DR-10
     - The first inverse FFT frame of a bin follows the forward frame that
       fills its reorder bank, so the one-port bank is read and written in
       the same cycles for one pipeline depth. The last inverse frame of each
       bin has the same conflict.
     - low
     - A bubble of one pipeline depth before those frames, about 0.01% of the
       search budget. As built, the frames of consecutive bins are
       interleaved, so the bubble falls before the first and the last inverse
       frame of a job, and each inverse frame waits for its bank to be
       complete (see DR-21).
     - ``test-acq_surface`` (surfaces and records bit-exact for K = 1, 2 and
       10), ``test-fft``
   * - DR-11
     - Reuse jobs J1 and J2 with a narrow job between them. J2 combines 8,192
       fresh samples with 32,768 samples from before J1, 4.7 ms older, sums
       two code phases and arms the wrong epoch without a flag.
     - medium
     - The capture keeps a capture number and a count of unbroken samples. A
       reuse job that does not fit runs as a normal job and says so, and
       every result carries the capture number.
     - ``test-acq_jobs`` (a narrow request between a job and a reuse job),
       ``test-top_acq_cold``
   * - DR-12
     - A job that waits for K x N new samples can never meet the C/A search
       target, because the wait alone is 3.68 M cycles and the processing
       adds 1.72 M.
     - medium
     - The capture RAM records as a ring while idle, and a job starts at once
       on the newest unbroken samples. The target is timed from the job push
       with at least 10 ms already captured.
     - ``test-acq_target``
   * - DR-13
     - The measurement latches code and carrier at index X, but C/N0 and lock
       flags are read when the record is built, up to 100 ms later and after
       the PLL has locked or the channel was requeued. An RTK filter then
       accepts an invalid carrier phase.
     - medium
     - The lock monitor keeps the current C/N0 and flags in a register array
       that the latch copies at the epoch sample.
     - Snapshot part: ``test-engine`` (``snapshot``). Lock array:
       ``test-lock_mon`` (every entry change compared). The latch's copy of
       the lock monitor's fields is not compared at the top level (known
       issues)
   * - DR-14
     - An L5 channel handed off from L1 with 30 m of ionospheric delay on L1
       starts 0.8 L5 chip late. Its prompt power looks like 25 dB-Hz, the
       fast outage detector drops it within 40 ms, and every restart repeats
       the offset.
     - medium
     - A signed code offset per channel, written by the host, is applied on
       partner arms. After a start the outage detector is held off until
       prompt power exceeds very-early and very-late or a programmable time
       has passed.
     - Arm code offset: ``test-engine`` (``arm``). Outage hold-off:
       ``test-lock_mon`` (``outage``), ``test-top_lock_partner``
   * - DR-15
     - The root cause of DR-02 seen as requeue storms. Every L5/E5a channel
       is lost after any gap of 9 or more samples, although the gap count is
       exact.
     - medium
     - As DR-02.
     - ``test-engine`` (``gaps``), ``test-top_gaps``


Later findings
--------------

A later review of the same architecture found the cases below. Each fix is
now in the specification or the architecture note. Those in units that are not
built yet are also listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 30 12

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-16
     - Genuine weak GPS satellites share about 600 almanac bits with strong
       ones, so the three-window cross-correlation test of DR-07 still drops
       them. Pilot channels carry no data, so after secondary removal their
       signs always match.
     - high
     - The cross-correlation test needs agreement in a programmable number of
       consecutive 32-bit windows, 24 by default (768 bits, more than
       the shared almanac span). A constant carrier-phase test for pilots
       was planned and is not built, so pilots are not tested (known
       issues).
     - ``test-lock_mon`` (``xcorr_genuine``: a shared 60-bit run every 300
       bits over 1,500 bits is never dropped)
   * - DR-17
     - A channel that was reassigned or stopped is reported with the lock
       flags and C/N0 of the previous satellite.
     - medium
     - Each entry of the lock register array keeps its generation tag, and an
       entry whose tag differs from the channel's reads as zero C/N0 and
       no lock.
     - ``test-lock_mon`` (``reinit``), ``test-lock_recovery`` (a partner
       that is not locked is dropped)
   * - DR-18
     - Merged gaps in one block can exceed the 8-bit gap advance without
       setting time-lost.
     - high
     - The block sequencer keeps the merged count at full width, advances the
       index by it, and marks the block time-lost (cause over range)
       above 255.
     - ``test-block_seq``, ``test-top_overrange``, ``test-engine``
       (``markers``)
   * - DR-19
     - A stopped sample clock is neither detected nor flagged.
     - medium
     - A processing-domain stall watchdog marks the next sample time-lost and
       raises ``EV_STALL``. Clearing the lock flags after a long stall
       belongs to the lock monitor.
     - ``test-top_stall``, ``test-top_stall_index``; lock part:
       ``test-lock_mon`` (``stall``)
   * - DR-20
     - The point at which a DMA record becomes visible to the host was not
       defined.
     - medium
     - ``WR_PTR`` and the record interrupt advance only past records whose
       every unit, and every earlier unit, has an OKAY response;
       allocation uses a separate internal pointer.
     - ``test-top_dma_commit``, ``test-top_dma``, ``test-host``
   * - DR-21
     - The FFT stages advance only on valid samples, so a frame's output
       leaves only while the next frame enters. A bin with K = 1 processed on
       its own never completes, because the frame after F0 would be I0, which
       needs F0's output. With bins interleaved, the peak scan of bin b would
       read the accumulator while the first inverse frame of bin b + 1 writes
       it.
     - high
     - The frames of all bins form one sequence F0 F1 I0 F2 I1 with a flush
       frame at the end of the job. An inverse frame waits until its reorder
       bank is complete, and the frame after a bin's first inverse frame waits
       until the previous bin's scan is done.
     - ``test-acq_surface`` (K = 1 jobs of several bins), ``test-acq_target``
   * - DR-22
     - Jobs are queued, so the ring is frozen, and a time-lost gap follows.
       Every later narrow job finds the ring frozen with enough samples, runs
       on data from before the gap and arms channels at a target stepped
       across a gap of unknown length.
     - high
     - A time-lost while frozen clears the unbroken count, so no later job
       uses those samples. A time-lost between the freeze and the arm
       withholds the arm and flags the record ``TIME_LOST``.
     - ``test-acq_jobs`` (time-lost case)
   * - DR-23
     - A normal job queued behind others runs on the frozen capture of the
       job before it, and a queue that never empties keeps the ring frozen,
       so a retry searches the same old samples again.
     - medium
     - Only a job pushed with ``reuse`` runs on a frozen ring. Any other job
       resumes recording and waits for fresh samples.
     - ``test-acq_jobs``
   * - DR-24
     - Counted gaps every few milliseconds restart the resampler, so a 10 ms
       job never collects its samples, waits forever and blocks every job
       behind it.
     - medium
     - None yet. Listed in the known issues.
     - none
   * - DR-25
     - The ring rules contradicted each other: a waiting job froze the ring
       and then waited for samples that a frozen ring cannot record.
     - medium
     - The rules were rewritten: a job that finds the ring recording waits
       for L samples and then freezes it.
     - ``test-acq_jobs``
   * - DR-26
     - Narrow requests taken lowest channel first, always ahead of the host
       queue, can starve high channels and the host without bound.
     - medium
     - Round-robin over the request map, and requests and host jobs
       alternate when both wait.
     - ``test-acq_jobs``
   * - DR-27
     - Any host command cleared a channel's narrow request, so a routine
       ``LOOP`` write silently cancelled a recovery.
     - medium
     - Only ASSIGN, ARM and STOP clear the request.
     - The filter in ``sgn_top`` has no test of its own. ``test-acq_jobs``
       covers the clear at the engine's port.
   * - DR-28
     - The code window of a narrow job is given in lags of a capture that is
       not known when the job is requested, and it cannot wrap around lag 0.
       A window of 2W + 1 lags or fewer has no noise lags and never detects.
     - medium
     - The small window is documented. Windows given as a sample index and
       converted at the job's start belong with the recovery sequencer.
     - none; listed in the known issues
   * - DR-29
     - The epoch count and secondary index of a job refer to the epoch at a
       target that the requester cannot know, so after a narrow job they are
       arbitrary, and an E1 pilot starts with a wrong secondary index.
     - medium
     - Secondary sync in the lock monitor corrects the index (DR-06). Not
       built yet.
     - none; listed in the known issues
   * - DR-30
     - The second peak uses the lag distance without wrap, so a peak at lag 0
       sees its own shoulder at lag N - 1, and a code that repeats in the
       frame gives equal peaks.
     - low
     - Both make detection conservative. The window rule for repeating codes
       is documented.
     - none; listed in the known issues
   * - DR-31
     - A job waiting behind a long queue while its channel's 8-bit tag wraps
       through 256 changes passes the tag check and arms a new satellite.
     - low
     - None; 256 tag changes while one job waits are not expected in use.
     - none; listed in the known issues
   * - DR-32
     - ``ENABLE``, ``ACQ_IF`` or the resampler settings changed during a
       job left the outcome undefined.
     - low
     - The control copies the settings when the job's data are taken, and
       the specification says the host keeps them during a job.
     - none
   * - DR-33
     - With a large power shift the noise lags truncate to zero, so any
       spike passes both detection tests.
     - low
     - Detection also requires a non-zero noise sum. A low noise floor is
       still biased down by the truncation.
     - ``test-acq_surface``
   * - DR-34
     - The cycle formula and the wait of the first inverse frame of a bin
       were stated differently in two documents.
     - low
     - Both documents now give the frame after that inverse frame as the one
       that waits.
     - ``test-acq_target``
   * - DR-35
     - Channel numbers 60 to 63 in ``JOB_ARM`` and the sign of ``per_aid`` were
       undefined, so a front end with an inverted spectrum scales the period
       the wrong way.
     - low
     - Channels above 59 count as stale. ``per_aid`` stays unsigned, which is
       listed.
     - none


Lock monitor and recovery review
--------------------------------

The lock monitor and recovery sequencer were specified in detail and then
reviewed the same way, by a reviewer who read only the requirements, the
architecture note and the interface specification. Every finding below was
fixed in the specification before the units were finished.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 30 12

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-36
     - The bit position was taken from the epoch count since the start, so
       after 65,536 epochs the 16-bit difference wraps and every bit
       boundary moves by 2^16 mod 20 = 16 epochs. C/N0 of a 45 dB-Hz channel
       reads about 33 dB-Hz and the bit signs are wrong.
     - high
     - The position advances by the epoch step of each report, modulo the
       bit length.
     - ``test-lock_mon`` (``saturation``: bit length 20 across the epoch
       wrap)
   * - DR-37
     - A weak false lock whose bits end just before the strong channel's is
       compared before the matching strong bit is recorded, so about half of
       real cross-correlation locks are never found.
     - high
     - The weak channel compares its previous bit, one bit late.
     - ``test-lock_mon`` (``xcorr_lead``)
   * - DR-38
     - A stall raises a loss for every locked channel at once, and 52 of 60
       are dropped by the eight-entry action queue and never recovered.
     - high
     - Stall losses reach the sequencer as a 60-bit map, outside the queue.
     - ``test-lock_mon`` (``stall``)
   * - DR-39
     - An index correction and a re-center a report apart share the
       engine's one pending code offset, so one is lost.
     - medium
     - After an offset action the lock monitor counts no side-peak window
       and runs no secondary search until two epochs later.
     - ``test-lock_mon`` (``order``)
   * - DR-40
     - A partner start waits for the partner to lock, with no end, and a
       waiting request can block the sequencer.
     - medium
     - A partner start whose partner is not locked is dropped with
       ``EV_DROP`` (cause 3).
     - ``test-lock_recovery``
   * - DR-41
     - A host job arms a channel after the sequencer stopped it, the narrow
       request is dropped as stale, and the wait for its result never ends.
     - medium
     - A wait ends when the channel's tag moves, except for the arm of its
       own narrow job.
     - not directed (known issues)
   * - DR-42
     - The partner's secondary index was derived from a 16-bit epoch
       difference since its edge and is wrong after 65 s.
     - medium
     - The lock monitor keeps each channel's bit or secondary phase, and the
       sequencer reads it with the partner's last clean report.
     - ``test-lock_recovery`` (partner arm fields)
   * - DR-43
     - The host cannot see the lock monitor's edge, so a ``LOOP`` command
       after bit sync loses it.
     - medium
     - A ``LOOP`` command to a synced channel makes the lock monitor send a
       recent edge again.
     - ``test-lock_mon`` (``resend``)
   * - DR-44
     - A pilot's edge reaches the loop processor one epoch before its index
       correction, so a four-quadrant interval closes on a wrongly wiped dump.
     - low
     - The edge is held until the corrected epoch.
     - ``test-lock_mon`` (``secsync``)
   * - DR-45
     - A side-peak window still counts the report after a re-center, which
       can slew twice.
     - low
     - As DR-39.
     - ``test-lock_mon`` (``sidepeak``)
   * - DR-46
     - A partner arm taken from a dump that ends a gap is up to 255 samples
       late.
     - low
     - Only reports with no skip flag are used.
     - ``test-lock_mon`` (peek answers)

