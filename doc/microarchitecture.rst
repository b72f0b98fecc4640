Seine-GNSS microarchitecture
============================

This note fixes the boundaries between the units inside ``sgn_top``. The
externally visible behaviour is in the interface specification, and the types
named here are in ``rtl/pkg/sgn_pkg.sv``. Every unit below runs on ``i_clk``
with the synchronous active-low ``i_rst_n`` unless it says otherwise.

Block diagram
-------------

::

   fe pins -> sgn_fe_capture -> sgn_cdc_fifo -> sgn_sample_cond -> sgn_block_seq
                 (i_fe_clk)                          |                 |
                                                 AGC stats        slot bus, events
                                                                       |
   sgn_regs -> sgn_cmd_arbiter -> sgn_corr_array (10 x sgn_corr_engine, sgn_code_ram)
                    ^                   |          |
                    |                   |       snapshots --> sgn_meas_latch <--> sgn_block_seq
                    |                   |                       ^          |
                    |             sgn_dump_collect              | mode     | measurement
                    |                   |                       | array    | records
                    |              dump queue --> sgn_tlp ------+          v
                    +------ rate updates ---------/    \----- dumps --> sgn_rec_writer -> AXI4
                                        |                                  ^
                                    lost-dump events ----------------------+

Sample interface
----------------

``sgn_fe_capture`` sits in the sample domain. It registers the four buses,
keeps the saturating drop count and the restart flag, and writes one
``fe_entry_t`` per clock into the FIFO.

.. list-table::
   :header-rows: 1

   * - module
     - port
     - description
   * - ``sgn_fe_capture``
     - ``i_fe_clk``, ``i_fe_rst_n``
     - sample clock and the effective sample-side reset from the FIFO
   * - 
     - ``i_fe_l1_i``, ``i_fe_l1_q``, ``i_fe_l5_i``, ``i_fe_l5_q``
     - pins
   * - 
     - ``o_wr_valid``, ``o_wr_entry``, ``i_wr_full``
     - FIFO write port (``fe_entry_t``)
   * - ``sgn_cdc_fifo``
     - ``i_wr_clk``, ``i_wr_rst_n``, ``o_wr_rst_n``
     - write clock, write-domain reset pin, effective write-side reset
       (own reset or the synchronized request from the read side)
   * - 
     - ``i_wr_valid``, ``i_wr_data``, ``o_wr_full``
     - write port, ``WIDTH`` bits
   * - 
     - ``i_rd_clk``, ``i_rd_rst_n``
     - read clock and reset
   * - 
     - ``o_rd_valid``, ``o_rd_data``, ``i_rd_ready``
     - read port; an entry is taken when valid and ready are both high
   * - ``sgn_sample_cond``
     - ``i_valid``, ``i_entry``, ``o_ready``
     - FIFO entries; ``o_ready`` is high outside reset
   * - 
     - ``i_cfg``
     - ``fe_cfg_t`` from the registers
   * - 
     - ``o_valid``, ``o_word``
     - ``cond_word_t``, one per arrived sample after the 16-sample delay
   * - 
     - ``o_stall``
     - one-cycle pulse when the stall limit is reached
   * - 
     - ``o_agc``, ``o_agc_seq``, ``o_agc_done``
     - host bank (``agc_stats_t``), window count and a pulse per closed
       window

The conditioner turns the FIFO entry's drop count and restart bit into
``gap_info_t``. The restart bit of the first entry after ``i_rst_n`` is
ignored. The stall watchdog counts cycles without an entry and marks the next
entry time-lost with cause ``TL_STALL``.

Block sequencer and slot bus
----------------------------

``sgn_block_seq`` keeps the sample index, writes conditioned words into the
three-block buffer, builds markers and drives the slot bus shared by all
engines.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_valid``, ``i_word``
     - conditioned words, never back-pressured
   * - ``i_meas_arm``, ``i_meas_idx``
     - next measurement epoch index from the measurement latch
   * - ``o_ra_start``, ``o_ra_slot``, ``o_ra_desc``
     - one-cycle pulse at the first cycle of a slot's read-ahead, the slot
       number and the ``blk_desc_t`` of its block, held until the next
       ``o_ra_start``
   * - ``o_smp_valid``, ``o_smp_slot``, ``o_smp_off``, ``o_smp``
     - one ``cond_smp_t`` per cycle while a slot is processed
   * - ``o_event_valid``, ``o_event``, ``i_event_ready``
     - ``event_t`` for gaps, time-lost and stalls, the head of the
       four-entry event queue, held until taken
   * - ``o_sample_idx``
     - index of the next sample to be written
   * - ``o_gap_pulse``, ``o_time_lost_pulse``, ``o_stall_pulse``
     - interrupt sources
   * - ``o_gap_count``, ``o_gap_samples``, ``o_time_lost``
     - saturating statistics and the live time-lost flag of the last marker
   * - ``o_word_valid``, ``o_word_idx``, ``o_word_smp``, ``o_word_gap``,
       ``o_word_lost``
     - the acquisition tap: every word written into a block (L1 part), one
       cycle after the write decision, with the gap and time-lost in front of
       it, words discarded before they are written counted in that gap

Slot bus timing:

* The samples of a slot follow its ``o_ra_start`` by exactly 64 cycles, one per
  cycle at offsets 0 to 63 in order.
* The read-ahead of slot k+1 of a block starts in the same cycle as the first
  sample of slot k. The read-ahead of slot 0 of the next block starts no
  earlier than the first sample of slot 5, and only once that block is
  complete, so idle cycles appear only between blocks.
* A block buffer is released after the last sample of slot 5.

Correlator array
----------------

``sgn_corr_array`` instantiates ten ``sgn_corr_engine`` and ``sgn_code_ram``.
It passes the slot bus to every engine and decodes the command RAM writes.

.. list-table::
   :header-rows: 1

   * - module
     - port
     - description
   * - ``sgn_corr_array``
     - slot bus inputs
     - as driven by ``sgn_block_seq``
   * - 
     - ``i_cram_valid``, ``i_cram_sel``, ``i_cram_eng``, ``i_cram_slot``
     - one command RAM write per cycle (``cram_sel_e``), engine index and
       channel slot
   * - 
     - ``i_cram_cfg``, ``i_cram_arm``, ``i_cram_upd``, ``i_cram_ofs``,
       ``i_cram_gen``
     - write data, one field per group
   * - 
     - ``i_code_we``, ``i_code_addr``, ``i_code_wdata``, ``o_code_wready``
     - host code RAM write; taken in a cycle where ``o_code_wready`` is high
   * - 
     - ``i_acq_rd``, ``i_acq_addr``, ``o_acq_ready``, ``o_acq_valid``,
       ``o_acq_data``
     - acquisition read port of the code RAM (see Resampler, ring and
       replica)
   * - 
     - ``o_dump_valid[e]``, ``o_dump[e]``, ``i_dump_pop[e]``
     - head of each engine's dump FIFO
   * - 
     - ``o_lost_valid[e]``, ``o_lost[e]``
     - one-cycle pulse and ``dump_t`` header fields of a dump dropped at
       engine e (accumulators zero)
   * - 
     - ``o_snap_valid[e]``, ``o_snap[e]``
     - measurement snapshots (``snap_t``), one per channel and measurement
       epoch
   * - ``sgn_corr_engine``
     - ``i_eng_id``
     - engine number, constant
   * - 
     - slot bus, command RAM write enables for its own RAMs and the data
       fields
     - as above
   * - 
     - ``o_code_addr[2]``, ``i_code_rdata``
     - prefetch addresses, stable from read-ahead cycle ``CODE_RD_CYCLE0``
       to ``CODE_RD_CYCLE0 + 2 * NUM_ENGINES``, and the broadcast read data
   * - 
     - dump FIFO head, lost pulse, snapshot
     - as above

The engine ports are fixed as follows, so its testbench can be written
before its body:

::

   module sgn_corr_engine (
     input  logic                          i_clk,
     input  logic                          i_rst_n,
     input  logic [ENG_W-1:0]              i_eng_id,
     input  logic                          i_ra_start,
     input  logic [SLOT_W-1:0]             i_ra_slot,
     input  blk_desc_t                     i_ra_desc,
     input  logic                          i_smp_valid,
     input  logic [SLOT_W-1:0]             i_smp_slot,
     input  logic [OFF_W-1:0]              i_smp_off,
     input  cond_smp_t                     i_smp,
     input  cram_we_t                      i_cram_we,
     input  chan_cfg_t                     i_cram_cfg,
     input  chan_arm_t                     i_cram_arm,
     input  rate_upd_t                     i_cram_upd,
     input  code_ofs_t                     i_cram_ofs,
     input  chan_gen_t                     i_cram_gen,
     output logic [1:0][CODE_AW-1:0]       o_code_addr,
     input  logic [CODE_DW-1:0]            i_code_rdata,
     output logic                          o_dump_valid,
     output dump_t                         o_dump,
     input  logic                          i_dump_pop,
     output logic                          o_lost_valid,
     output dump_t                         o_lost,
     output logic                          o_snap_valid,
     output snap_t                         o_snap
   );

``i_cram_we`` holds one write enable per group and channel slot, and at most
one bit is set in a cycle. ``o_dump`` is the head of the two-entry dump FIFO,
valid while ``o_dump_valid`` is high, and ``i_dump_pop`` removes it. The code
RAM data for word w arrives on ``i_code_rdata`` in read-ahead cycle
``CODE_RD_CYCLE0 + 2 * i_eng_id + w + 1``.

``sgn_code_ram`` reads engine e's word w at read-ahead cycle
``CODE_RD_CYCLE0 + 2e + w`` (cycle 0 is the ``o_ra_start`` cycle) and
presents the data on the broadcast bus in the next cycle. Host writes take any
other cycle.

Engine storage
~~~~~~~~~~~~~~

Each engine keeps its six channels in two register-file RAMs (``sgn_ram_2p``)
and a small flop array for the generation groups. Apart from these it holds
in flops only the slot it is preparing, the slot it is running and what the
write-back of the slot before still needs.

The command RAM has one row per channel slot with four groups side by side
(``cmd_row_t``: ``chan_cfg_t``, ``chan_arm_t``, ``code_ofs_t`` and
``rate_upd_t``, from the least significant bit). Each group starts on a
64-bit lane boundary (``CMD_LANE_W``), and the spare bits after it are
written with zeros and never read. The nine-bit generation group
(``chan_gen_t``) would need a lane and a macro column of its own, so it is
kept in a second ``sgn_ram_2p`` of six words that maps to flops, at the same
address and read in the same cycle. A command write carries one group and
enables only the lanes of that group, so a write takes one cycle whatever
the group. The engine reads the row and the generation group of channel
``i_ra_slot`` in the ``i_ra_start`` cycle and uses the read data, which the
wrappers hold, for the rest of the read-ahead. A channel therefore sees either all of a
group or none of it, and a command written later in the read-ahead applies
from the channel's next read-ahead. The written flags of the generation,
configuration and arm groups and the written-since-read flags of the update
and offset groups stay in flops, because RAM contents are unknown after
reset.

The context RAM gives every channel sixteen 64-bit words at address
``{slot, word}``. A context that has not been written since reset reads as
zeros at the head word, and it counts as written once a channel with both
code groups has been through a slot.

.. list-table::
   :header-rows: 1

   * - word
     - contents
     - written
   * - 0
     - state, tag, ``at_start``, ``first``, pending update and offset,
       offset active, epoch, secondary index, chip, carry, generator lead
     - write-back, run position 11
   * - 1
     - both LFSRs, generator chip, noise LFSR
     - run position 1
   * - 2, 3
     - code and noise history, bits 63 to 6 (the lower bits are never
       selected)
     - run positions 2 and 3
   * - 4
     - arm target
     - read-ahead cycles 60 to 63, on a new tag or a late arm
   * - 5
     - code period
     - read-ahead cycles 60 to 63, on a new tag
   * - 6
     - carrier and code rate
     - run position 63
   * - 7
     - carrier cycle count, code-rate offset
     - write-back, run position 12
   * - 8
     - code fraction, carrier phase
     - write-back, run position 13
   * - 9 to 14
     - accumulator pair of each tap
     - write-back, run positions 4 to 9
   * - 15
     - blank, gap and time-lost flags, flagged count
     - write-back, run position 10

Run positions count the samples of a slot from 0, and the write-back writes
the slot before the one running. Every word is written whole.

Read-ahead schedule
~~~~~~~~~~~~~~~~~~~

Cycle 0 is the ``i_ra_start`` cycle. Each context word is read one cycle
before the cycle in the table, where it is on the RAM output, and the
consumer takes it in that cycle. Nothing stages the whole context.

.. list-table::
   :header-rows: 1

   * - cycle
     - on the RAM output
     - taken by
   * - 1
     - head word, command row
     - decode (new tag, state), head register
   * - 2, 3, 4
     - generator, code history, noise history
     - stepper, which runs from cycle 5 and is done by ``WIN_CYCLE`` (62)
   * - 3
     - (head register)
     - window placement and code RAM addresses (``PLACE_CYCLE``)
   * - 5
     - target
     - start decision, target register
   * - 6
     - period
     - target advance
   * - 7, 8
     - cycle word, rates
     - offset rate, rates before and after the dump
   * - 9 to 14
     - (rates)
     - shared multiplier, four gap steps and the start fraction in two
       halves
   * - 16
     - phase word
     - NCO start values
   * - 20 to 25
     - tap accumulators
     - base registers of the accumulators
   * - 26
     - flags word
     - base flag registers
   * - 63
     - cycle word
     - NCO load and slot record (``SLOT_LOAD_CYCLE``)

A new tag replaces the target, period, rate, cycle and phase words with the
arm group and zeros, and a start replaces the accumulator and flag words with
zeros. Both replacements are made once, on the RAM output, for every
consumer. The head and generator words pass as they are read, so a new tag
keeps the generator.

The code generator takes each tap's secondary chip from four bits fixed at
``PLACE_CYCLE``: the chips on either side of the window's epoch boundary,
once for a prompt still before the boundary and once for a prompt past it.
Both pairs come from the head's secondary index unless an offset with
``sec_set`` is due in this read-ahead. The second pair then holds the set
index and the one before it, and the NCO loads the set index at the dump
instead of the increment. A window that starts at chip 0 has its boundary
behind the prompt, so it never takes the set index.

Write-back
~~~~~~~~~~

The context RAM has one read and one write port. Reads follow the read-ahead
and writes follow the run, so a write never addresses the slot being read.

* The stepper holds a slot's generator until the next read-ahead reloads it
  at cycle 2, so run positions 1 to 3 take it from there.
* The rates after the last sample are written at run position 63, straight
  from the slot record.
* The accumulators change roles at the first sample of a slot. The running
  registers take the base registers, and the base registers take the final
  values of the slot before, which leave one tap per cycle at positions 4
  to 9 of the new run. The base registers are reloaded from cycle 20 of the
  next read-ahead, after the last of them has left.
* The flags and flagged count change roles in the same way and leave at
  position 10.
* The NCO keeps a final record of the slot at its last sample (phases, cycle
  count, epoch state, tag), valid until the end of the next run, and
  positions 11 to 13 write it.
* Target and period take the first free cycles from read-ahead cycle 60.
  Only the rate write of the slot before can fall there, because that slot's
  run is at position 60 or later, so both are written by cycle 63.

A slot whose run is followed by an idle gap keeps its write-back pending
until the next run, which comes before its own next read-ahead.

With this storage one engine synthesizes to 39,967 cells, 5,469 of them
flip-flops, and 13 macros (``make timing-engine``). The largest groups of
flip-flops are the dump FIFO (two entries of 437 bits), the wrapper's hold
register of the command row, the slot record and the accumulators with their
base registers.

Dump FIFO and snapshot
~~~~~~~~~~~~~~~~~~~~~~

A dump enters the two-entry FIFO in the cycle of its sample. A full FIFO
takes it when its head is popped in that same cycle. Otherwise the dump is
dropped and reported on ``o_lost`` in the next cycle, while both older dumps
are still waiting. The snapshot fields are held where each is known (NCO,
slot number, tag and index, flagged count) and presented together with
``o_snap_valid``.

Command arbiter
---------------

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_host_valid``, ``i_host_cmd``, ``o_host_ready``
     - ``host_cmd_t``
   * - ``i_seq_valid``, ``i_seq_cmd``, ``o_seq_ready``
     - ``seq_cmd_t``
   * - ``i_tlp_valid``, ``i_tlp_cmd``, ``o_tlp_ready``
     - ``tlp_cmd_t``
   * - ``i_ra_start``
     - engine read cycle, no write is issued in it
   * - command RAM write bus
     - towards ``sgn_corr_array``
   * - ``o_ch_state[ch]``
     - ``chan_gen_t`` of every channel, the arbiter's own copy
   * - ``o_discard_pulse``
     - a stale sequencer or loop command was discarded

The engines read the whole command row of a channel in one cycle, the
read-ahead pulse as delayed by the fan-out register of the array. The arbiter
issues no write in the cycle of its own ``i_ra_start``, so that write reaches
the engines in the cycle after their read, and a write never meets an engine
read. A group is written in one cycle, so an engine sees all of it or none.

ASSIGN writes the generation group (new tag, stopped) and then the
configuration group, so a running channel stops before its code changes. ARM
writes the arm group and then the generation group, so an engine that sees the
new tag also sees the new arm parameters. Engines read the arm group only when
the tag changes. The arbiter keeps the ``seq`` toggles of the rate and offset
groups.

Dump collector and record writer
--------------------------------

``sgn_dump_collect`` pops the engine FIFOs round robin, one dump per cycle,
into the 64-entry dump queue and turns lost-dump pulses into ``EV_DUMP_LOST``
events, keeping ``DUMP_LOST``. Each engine's losses wait in a two-entry queue,
and one queue head a cycle moves into the event output, round robin. A loss
that finds its queue full is counted for ``EVENT_DROP`` bits 15:8. It presents ``o_dq_valid``, ``o_dq_dump`` and
takes ``i_dq_pop``, and presents ``o_event_valid``, ``o_event`` with
``i_event_ready``.

``sgn_rec_writer`` takes dumps from the loop processor, measurement records
from the measurement latch, events from the block sequencer, the collector and
the recovery sequencer through four-entry FIFOs of its own, each with a ready
back to its source, ``dma_cfg_t`` and the ring pointers, and
drives the AXI4 master. It reports ``dma_status_t`` and the ``REC``,
``DMA_ERR`` and ``REC_DROP`` interrupt pulses.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_dq_valid``, ``i_dq_dump``, ``o_dq_pop``
     - dumps passed on by the loop processor (``dump_t``)
   * - ``i_meas_valid``, ``i_meas_rec``, ``o_meas_pop``
     - one measurement record (``meas_rec_t``), held until popped
   * - ``i_seq_ev_valid``, ``i_seq_ev``, ``o_seq_ev_ready``
     - block sequencer events
   * - ``i_col_ev_valid``, ``i_col_ev``, ``o_col_ev_ready``
     - collector events
   * - ``i_rs_ev_valid``, ``i_rs_ev``, ``o_rs_ev_ready``
     - recovery sequencer events, queued like the collector's and taken
       after them
   * - ``i_cfg``, ``o_status``
     - ``dma_cfg_t`` and ``dma_status_t``
   * - ``o_rec_pulse``, ``o_err_pulse``, ``o_drop_pulse``
     - interrupt sources
   * - ``o_m_*``, ``i_m_*``
     - AXI4 write master (no read channels)

The writer judges one record at a time. Events come first, since their
sources hold them in short queues, and dumps and measurement records take turns, so neither source
can hold the other off. A measurement record arrives fully formatted except
for its sequence number, and its length (one or two units) comes from its
header. It is accepted, or dropped and counted in ``REC_DROP``, under the
same rules as a correlator record. The latch keeps the rest of a set in its
RAM meanwhile, so a slow ring turns into ``MEAS_OVERRUN`` at a later epoch
rather than into lost records.

Registers
---------

``sgn_regs`` holds every register of the interface specification, the staging
registers and the interrupt status. It issues ``host_cmd_t`` to the arbiter and
code RAM writes, and it collects status from every unit.
The lock and recovery registers (0x0E00 to 0x0FFC) sit in their own
``sgn_regs_lock``, which registers its read value one cycle before the common
read sample, so the 60 ``LOCK_STATE`` entries add no logic to the shared read
path. ``LOCK``, ``LPROF_CMD`` and ``TMPL_CMD`` are pulses with the staged
settings, like ``LOOP`` and ``PROF_CMD``, and never wait for the arbiter.
``STATUS.STALLED`` is also an output, for the lock monitor's stall clear.

Loop processor
--------------

``sgn_tlp`` sits between the dump queue and the record writer. Its ports are
fixed as follows, so its testbench can be written before its body.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_dq_valid``, ``i_dq_dump``, ``o_dq_pop``
     - head of the dump queue (``dump_t``)
   * - ``o_rec_valid``, ``o_rec_dump``, ``i_rec_pop``, ``i_corr_en``
     - dumps of channels enabled in ``CORR_EN``, in order, towards the writer
   * - ``i_snoop_arm``, ``i_snoop_cfg``, ``i_snoop_ch``,
       ``i_snoop_carr_rate``, ``i_snoop_code_rate``, ``i_snoop_band``
     - one-cycle pulses when the arbiter writes a channel's arm group (with
       its two rates) or configuration group (with its band)
   * - ``o_upd_valid``, ``o_upd``, ``i_upd_ready``
     - rate updates (``tlp_cmd_t``) to the arbiter
   * - ``i_loop_we``, ``i_loop_ch``, ``i_loop_cfg``
     - ``LOOP`` command (``loop_cfg_t``)
   * - ``i_prof_we``, ``i_prof_idx``, ``i_prof``
     - ``PROF_CMD`` (``loop_prof_t``)
   * - ``i_aid_l1``, ``i_aid_l5``
     - aiding factors
   * - ``i_edge_valid``, ``i_edge``
     - bit and secondary edges of the lock monitor (``lock_edge_t``), a
       one-cycle pulse each, held per channel until its next dump
   * - ``o_rep_valid``, ``o_rep``
     - one loop report (``loop_rep_t``) per dump, a one-cycle pulse
   * - ``o_lock``
     - the mode array, ``lock_entry_t`` per channel

``sgn_regs`` drives the ``LOOP`` and ``PROF_CMD`` ports directly, since they
do not go through the arbiter.

The snooped rates are ``RATE_W`` bits, the carrier rate signed, and the band
is a ``band_e``. ``i_corr_en`` and ``o_lock`` have one entry per channel.

The loop processor works on one dump at a time through a fixed schedule of 79
steps, so a dump is reported 80 cycles after it is taken and the next dump
can be taken in that same cycle. Back to back, 60 dumps therefore take 4,800
cycles of the 15,360 allowed, which the burst case of ``make test-tlp``
measures, and an assertion in ``sgn_tlp`` checks the 80 cycles on every dump.
The units below are shared across the schedule, and every result is captured
at a fixed step.

.. list-table::
   :header-rows: 1

   * - unit
     - latency
     - use per dump
   * - state RAM (``sgn_ram_sp``, 60 x 756 bits)
     - 1
     - read when the dump is taken, written at the last step
   * - multiplier, 28 x 28 bits signed
     - 4
     - 12 squarings for the tap powers, 4 FLL pair products, 7 loop
       coefficients, the aiding product
   * - CORDIC (``sgn_cordic``), one iteration per stage
     - 20
     - ``phi``, ``ferr``, ``ME`` and ``ML`` on consecutive steps, then the
       ratio ``D``
   * - 56-bit adder, 28 bits per stage
     - 2
     - the nine additions of the loop filters
   * - remainder by the coherent length
     - 18
     - one restoring subtraction per step for the interval position

The interval position and the power and pair products run first, and the
coherent and FLL sums are final at step 22. The discriminators follow, and
the filters start as soon as ``phi`` and ``ferr`` are out, so they wait only on
the ratio for the code loop. A channel's settings, profile, snooped rates and
aiding factor are copied when its dump is taken from the queue. A ``LOOP``
command in that same cycle therefore applies from the channel's next dump,
and a dump that has been taken is finished with what it copied. The rate update
of a closing interval enters a four-entry FIFO at the last step, and a dump is
taken only while that FIFO has room, so no update is lost while the arbiter
holds ``i_upd_ready`` low. Forwarded dumps wait in a two-entry FIFO, and a dump
of a channel enabled in ``i_corr_en`` is taken only while that FIFO has room.
Neither stall changes the schedule of a dump already taken.

Lock monitor and recovery
-------------------------

The lock monitor and the recovery sequencer sit after the loop processor.
Their types are in ``rtl/lock/sgn_lock_pkg.sv``.

::

   sgn_tlp --reports--> sgn_lock_mon --actions--> sgn_recovery_seq --commands--> sgn_cmd_arbiter
      ^  mode array ------^   |   |  \--edges------------^      |  ^        \--narrow requests--> sgn_acq
      +------------ edges ----+   |                             |  +-- arms ------------------------/
                                  +-- register array --> sgn_meas_latch, sgn_regs, sgn_recovery_seq
                                                                +-- events --> sgn_rec_writer

``sgn_lock_mon`` ports:

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_rep_valid``, ``i_rep``
     - loop reports (``loop_rep_t``), one-cycle pulses at least 80 cycles
       apart
   * - ``i_cfg_we``, ``i_cfg_ch``, ``i_cfg``
     - ``LOCK`` command (``lock_cfg_t``)
   * - ``i_prof_we``, ``i_prof_idx``, ``i_prof``
     - ``LPROF_CMD`` (``lock_prof_t``)
   * - ``i_xc_cfg``, ``i_xc_clear``
     - cross-correlation settings (``xc_cfg_t``) and a one-cycle pulse per
       table entry whose history a register write restarts
   * - ``i_stall``, ``i_stall_limit``
     - ``STATUS.STALLED`` and ``LOCK_STALL``
   * - ``i_loop_we``, ``i_loop_ch``
     - ``LOOP`` command, which makes a synced channel send its edge again
   * - ``i_snoop_cfg``, ``i_snoop_arm``, ``i_snoop_upd``, ``i_snoop_ch``,
       ``i_snoop_band``, ``i_snoop_sec_len_m1``, ``i_snoop_sec_code``,
       ``i_snoop_carr_rate``, ``i_snoop_arm_epoch``, ``i_snoop_arm_sec``
     - one-cycle pulses when the arbiter writes a configuration, arm or
       update group, with the fields kept (the carrier rate of an arm or an
       update)
   * - ``i_mode``
     - the loop processor's mode array
   * - ``o_lock``
     - the register array, ``lock_entry_t`` per channel
   * - ``o_edge_valid``, ``o_edge``
     - edges (``lock_edge_t``) to the loop processor and the sequencer
   * - ``o_act_valid``, ``o_act``, ``i_act_ready``
     - head of the action queue (``lock_act_t``)
   * - ``o_stall_loss``
     - one-cycle pulse of the 60 channels lost by a stall
   * - ``i_peek_valid``, ``i_peek_ch``, ``o_peek_ready``, ``o_peek_valid``,
       ``o_peek``
     - last clean report, sync phase and carrier rate of one channel
       (``lock_peek_t``), the data a fixed number of cycles after the request
       is taken
   * - ``o_drop_count``
     - ``LOCK_DROP``

Inside it, ``sgn_lock_xcorr`` runs the cross-correlation test of one bit
event (``i_start``, ``i_bit``, then ``o_done`` with ``o_hit`` and
``o_strong``), with the settings, the register array and the carrier rates
as inputs, and keeps the strong histories and the pair counts.
``sgn_lock_secsync`` runs the secondary sync of one pilot report
(``i_start``, ``i_in`` of type ``sec_in_t``, then ``o_done`` with ``o_res``
of type ``sec_res_t``), records the secondary codes and arm indices from the
snoop ports, and keeps the replica index and sign history of every channel.
The lock monitor waits for ``o_done`` before it ends a report, so actions
leave in the order of the specification.

The lock monitor works on one report at a time through a fixed schedule of
54 steps. The next report is fetched from the queue in the cycle the previous
one ends, so back to back a report takes 54 cycles against the 80 cycles
between reports at the fastest. The last step waits only while a
cross-correlation test or a secondary search is still running, and an
assertion in ``sgn_lock_mon`` checks that every report reaches it 54 cycles
after it is fetched. The channel's state is read at step 2, when its
settings, profile, band and secondary length are copied, so a ``LOCK`` or
``LOOP`` command from then on applies to its next report. The state, the
register-array entry and the edge are written at the last step.

.. list-table::
   :header-rows: 1

   * - unit
     - latency
     - use per report
   * - report queue (``sgn_ram_2p``, 64 x 283 bits)
     - 1
     - written by a report, read when it is fetched
   * - state RAM (``sgn_ram_sp``, 60 x 610 bits)
     - 1
     - read at step 2, written at the last step
   * - multiplier (``sgn_tlp_mul``), 28 x 28 bits signed
     - 4
     - two position quotients, two noise-floor products, two squares, two
       for ``M * AWB``, two for the phase-lock test, the scaled logarithm
   * - CORDIC (``sgn_cordic``), linear
     - 20
     - the ratio of the estimate
   * - two-stage adders (``sgn_lock_add``)
     - 2
     - ``ANB``, ``AND``, ``AWB``, ``A`` and ``B'``
   * - peek RAM (``sgn_ram_sp``, 60 x 79 bits)
     - 1
     - written by a report with ``skip`` clear, read by a peek

We use no divider. A position (the bit position, a pilot's interval place or
its true index t) is its value minus the length times a quotient, and the
quotient comes from a multiply by ``ceil(2^24 / length)`` from a constant
table. This is exact for values below 2^17 and lengths up to 128, and the
bit position is ready at step 10. The histogram serves a data channel only
until sync and the NWPR sums only after it, so they share one field of the
RAM word, which keeps the state in three 64 x 256 macros.

* The secondary search starts at step 4 and the cross-correlation test at
  step 13.
* A loss enters the action queue at step 52 and a data channel's side peak
  at step 53. A cross-correlation or secondary-index action enters at the
  last step, and so does a pilot's side peak, which waits for the secondary
  search because a report that raises ``SEC_SET`` counts into no side-peak
  window.
* A held secondary edge, or the edge sent again after a ``LOOP`` command,
  leaves at the last step of the channel's first report that allows it.
  A channel has sync from the last step of the report that finds it, so a
  ``LOOP`` command that arrives while that report is processed asks for no
  edge again, and the report sends its own edge.
* An entry of the register array takes the report's changes on top of its
  value at the last step, so a stall clear during the report is kept. Its
  mode bits come from the mode array at that time.
* A peek request is taken in any cycle but the last step of a report, when
  the peek RAM is written. Its answer leaves two cycles after the request is
  taken.

``sgn_recovery_seq`` ports:

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_cfg``, ``i_tmpl_we``, ``i_tmpl_idx``, ``i_tmpl``
     - ``rec_cfg_t`` and ``TMPL_CMD`` (``rec_tmpl_t``)
   * - ``i_prof_we``, ``i_prof_idx``, ``i_prof``
     - ``LPROF_CMD``, for the re-center slew of each lock profile
   * - ``i_lock_we``, ``i_lock_ch``, ``i_lock_cfg``, ``i_lock_start``
     - ``LOCK`` command and its ``start`` bit
   * - ``i_acq_if``, ``i_aid_l5``
     - ``ACQ_IF`` and ``TLP_AID_L5``
   * - ``i_host_clear``, ``i_host_clear_ch``
     - a host ``ASSIGN``, ``ARM`` or ``STOP`` taken by the arbiter
   * - ``i_ch_state``, ``i_lock``
     - channel tags and the register array
   * - ``i_act_valid``, ``i_act``, ``o_act_ready``, ``i_stall_loss``
     - actions of the lock monitor
   * - ``o_peek_valid``, ``o_peek_ch``, ``i_peek_ready``, ``i_peek_valid``,
       ``i_peek``
     - reads of a channel's last report
   * - ``i_snoop_cfg``, ``i_snoop_ch``, ``i_snoop_chan_cfg``
     - configuration group writes of the arbiter (``chan_cfg_t``), for the
       codes of narrow jobs and the secondary length
   * - ``i_acq_rec_valid``, ``i_acq_rec``, ``i_acq_rec_pop``
     - acquisition records as the record writer takes them
   * - ``i_sample_idx``
     - the sample index, for event records
   * - ``o_req_valid``, ``o_req``
     - narrow requests (``acq_req_t``) to the acquisition engine
   * - ``i_arm_valid``, ``i_arm``, ``o_arm_ready``
     - arms of the acquisition engine
   * - ``o_seq_valid``, ``o_seq_cmd``, ``i_seq_ready``
     - the sequencer port of the arbiter
   * - ``o_ev_valid``, ``o_ev``, ``i_ev_ready``
     - events (``event_t``) to the record writer
   * - ``o_loss_pulse``, ``o_recovery_pulse``
     - interrupt sources
   * - ``o_req_map``, ``o_wait_map``, ``o_ev_drop``
     - status registers

The loop processor gains ``i_edge_valid`` and ``i_edge``, and the record
writer a third event source ``i_rs_ev_valid``, ``i_rs_ev``,
``o_rs_ev_ready``, taken like the collector's events.

Measurement latch
-----------------

``sgn_meas_latch`` takes the measurement settings from ``sgn_regs``
(``meas_cfg_t``, the ``LOAD`` and ``ONESHOT`` pulses with the staged index) and
returns ``meas_status_t``. It arms the block sequencer through ``i_meas_arm``
and ``i_meas_idx`` and sees the mark on ``o_meas_done``. It collects the
engines' snapshots, copies ``o_lock`` of the loop processor and presents
measurement records to the record writer.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_cfg``
     - ``meas_cfg_t`` (``MEAS_CTRL.PERIODIC`` and ``MEAS_PERIOD``)
   * - ``i_load``, ``i_oneshot``
     - one-cycle pulses of ``MEAS_CMD.LOAD`` and ``MEAS_CMD.ONESHOT``
   * - ``i_index``
     - staged index (``MEAS_INDEX_HI``, ``MEAS_INDEX_LO``), ``IDX_W`` bits
   * - ``o_status``
     - ``meas_status_t`` for ``MEAS_STATUS`` and ``MEAS_OVERRUN``
   * - ``o_meas_arm``, ``o_meas_idx``
     - to ``i_meas_arm``, ``i_meas_idx`` of ``sgn_block_seq``
   * - ``i_meas_done``
     - from ``o_meas_done`` of ``sgn_block_seq``
   * - ``i_snap_valid[e]``, ``i_snap[e]``
     - snapshots of ``sgn_corr_array``
   * - ``i_lock[ch]``
     - ``o_lock`` of ``sgn_tlp``
   * - ``o_rec_valid``, ``o_rec``, ``i_rec_pop``
     - measurement records to ``sgn_rec_writer`` (``meas_rec_t``)

Common epoch
~~~~~~~~~~~~

The latch keeps the periodic index, a periodic armed flag, the pending
one-shot and a copy of the target register of the sequencer. The armed flag
is set while ``PERIODIC`` is set and is cleared by the mark that advances the
periodic index once ``PERIODIC`` is clear, so an epoch armed before the clear
is still marked. ``MEAS_STATUS`` bit 1 shows this flag, including while an
earlier one-shot is the sequencer's target.

The wanted target is the earlier of the pending one-shot and the armed
periodic index, the one-shot when they are equal. The 48-bit indices are
compared in two stages (the low 32 bits and the high 16 bits, then the two
results combined), and the next periodic index is summed all the time in two
stages (the low 32 bits plus the clamped period, then the carry into the high
16 bits). The clamp of ``MEAS_PERIOD`` is a registered compare of its own,
so a period written within three cycles of a mark applies from the next one.
Every stage holds one 32-bit compare or add for 368.28 MHz. A write of either
index restarts a two-cycle settle count, and the sequencer is armed only once
the compare has caught up.

The copy records whether the held target is the one-shot index, the periodic
index, or both. A ``LOAD`` or ``ONESHOT`` clears the matching bit. The
sequencer is armed again only when the wanted index differs from the held
one. When a new one-shot or ``LOAD`` gives the index already held, the copy
only gains the bit, and the sequencer is left alone. We avoid an arm with an
unchanged index because an arm that lands in the hit cycle leaves the
sequencer armed on a passed index, which would mark a second set one block
later.

``o_meas_done`` arrives one cycle after the sequencer's hit, so the latch
delays its copy by a cycle and takes the marked target from there. An arm in
the hit cycle wins in the sequencer, and the copy stays valid. The mark
consumes the one-shot if the marked target served it, and advances the
periodic index by the clamped period if the marked target served that,
unless a ``ONESHOT`` or ``LOAD`` replaced the index in the hit cycle or the
mark cycle. One mark can do both. The header's one-shot bit is the consume
decision, and its requested index is the marked target.

Whether a mark reaches an index is judged on the armed index, because the
latched index is only known once the snapshots arrive. A passed target
that is marked at a sample beyond the other pending index therefore does not
serve it, and that index is armed next and marked in the following block,
flagged as moved.

Sets and banks
~~~~~~~~~~~~~~

Every mark increments the set number and allocates the next bank, or, with
both banks held, drops the set and counts an overrun. The bank, the drop
decision, the requested index, the one-shot flag, the set number and the
overrun count are fixed at the mark. The mark goes into a four-entry FIFO,
since the set's snapshots follow about one block later and the sequencer
marks at most one epoch per block.

All ten engines present the snapshot of the same slot in the same cycle, so a
set arrives as six batches of ten, one slot apart, in slot order. The latch
counts batches to find the set boundary and the slot. At the first batch it
copies the mode array (slots 1 to 5), and the slot 0 entries are taken from
the live array in that cycle. The tag rule is applied as the batch is
captured, and the latched index and the running bits are taken from the
snapshots. Batches of a dropped set are counted and discarded.

A batch is written into the measurement RAM one entry per cycle from a
holding buffer. Two buffers are needed because the last batch of one set and
the first of the next can arrive in consecutive cycles, when the two epochs
sit at the end and at the start of adjacent blocks.

.. list-table::
   :header-rows: 1

   * - storage
     - size
   * - measurement RAM (``sgn_ram_2p``)
     - 128 entries of 231 bits (the channel record fields and the tag), bank
       in the top address bit
   * - holding buffers
     - 2 x 10 entries of 231 bits, in flops
   * - mode array copy
     - 50 ``lock_entry_t``, in flops
   * - per bank
     - requested and latched index, one-shot flag, set number, overrun
       count, running mask

Records
~~~~~~~

A bank becomes ready when the last entry of its sixth batch is written. The
latch then loads the header into its output register and, for each running
channel from the lowest, reads the RAM and loads the channel record in the
next cycle. A read is issued only when the output register will be free, so
a record can follow every other cycle. The running mask loses a bit with
every read, and the bank is released as the last record (or the header, with
no running channel) is loaded. Banks are allocated, filled and presented in
mark order, so two one-bit pointers are enough.

Acquisition engine
------------------

The acquisition engine sits beside the tracking path. It takes the
conditioned L1 words at the block sequencer's word stage, records them
resampled in its ring, and uses the command arbiter's sequencer port for the
arm of a job and the record writer for its result.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``sgn_acq``
     - acquisition top, wiring only
   * - ``sgn_acq_resampler``
     - IF mix, integrate-and-dump resampler, requantizer
   * - ``sgn_acq_capture``
     - 65,536-sample ring, unbroken count, capture number
   * - ``sgn_acq_codegen``
     - replica at the resampled rate from the LFSR pair or the code RAM
   * - ``sgn_fft_r22``
     - radix-2^2 single-path delay-feedback FFT, 4,096 or 16,384 points
   * - ``sgn_acq_xcorr``
     - frame schedule, Doppler wipe-off, code spectrum, product, reorder banks
   * - ``sgn_acq_accum``
     - non-coherent accumulator and the window scan
   * - ``sgn_acq_peak``
     - streaming peak, second peak, noise, detection, best bin
   * - ``sgn_acq_ctrl``
     - job queue, narrow requests, ring control, arm, result record

FFT
~~~

``sgn_fft_r22`` is a single-path delay-feedback pipeline of seven radix-2^2
stages, with natural order in and bit-reversed order out. Stage s works on
blocks of ``L = 16,384 / 4^s`` points. Its BF2I has a feedback delay of L/2
samples, its BF2II one of L/4, and a twiddle rotation follows the BF2II in
every stage but the last. For 4,096 points stage 0 passes its samples
through with its own register depth, so both sizes have the same latency.

Each stage advances its position counter and its delay lines on valid
samples only. The registers between and inside the stages always move and
carry a valid, a clear and a size bit with every sample, so a clear restarts
each stage as it passes, and the samples ahead of it finish under the old
alignment. Sample k after a clear (from 0) pushes out position ``(k + 1) mod
N``, which is marked valid from k = N - 1 on. We note two consequences:

* A valid input reaches the output 40 cycles later: an input register, six
  cycles in each of stages 0 to 5, two in stage 6 and an output register
  (``a_latency`` in ``sgn_fft_r22``).
* The last sample of a flush frame also pushes out position 0 of the flush
  frame, so F frames and a flush give ``F x N + 1`` valid outputs. The extra
  one carries ``o_first`` and is discarded with the flush frame.

A BF2I difference ``h(a0 - a2)`` covers -2^15 to +2^15, one value more than
16 bits hold, and the specification does not saturate it. The BF2I results
and both delay lines of a stage therefore carry 17 bits per component, and
the BF2II saturates back to 16.

Delay lines above 4,096 bits sit in ``sgn_ram_sp`` with 68-bit words of two
samples. The even sample of a pair reads the word of the next pair and the
odd sample writes the pair before its own, so the one port serves a sample
every cycle. The read word goes into a register and is held until both of
its samples have passed, so bubbles of any length are allowed. Smaller delay
lines are valid-enabled shift registers.

The exponent ``n x (0, 2, 1, 3)[q]`` of a sample, with q its output quarter
and n its offset in the quarter, is kept as a running sum beside the
position. It is folded into the first octant and looked up in an
eighth-wave table of ``L/8 + 1`` entries holding the 15-bit magnitudes of
``rint(2^14 cos)`` and ``rint(2^14 sin)``, and the octant then swaps and
negates them. The tables are case ROMs in ``sgn_fft_twiddle.sv``, written
by ``sgn_fft_twiddle_gen.py``. The generator checks that the fold gives the
specified twiddle for every exponent of every stage and that no value lies
within 10^-6 of a rounding tie, so the table does not depend on the
floating-point library. ``--check`` compares the committed file with its
output. The rotation registers the fold, the table, the signs, the four
16 x 16 products, the two 32-bit sums, and the rounding with saturation.

.. list-table::
   :header-rows: 1

   * - stage
     - L
     - BF2I delay
     - BF2II delay
     - delay storage
     - twiddle table
     - cycles
   * - 0
     - 16,384
     - 8,192
     - 4,096
     - 4 + 2 ``fakeram7_2048x39``
     - 2,049 entries
     - 6
   * - 1
     - 4,096
     - 2,048
     - 1,024
     - 2 ``fakeram7_2048x39`` + 2 ``fakeram7_256x256``
     - 513 entries
     - 6
   * - 2
     - 1,024
     - 512
     - 256
     - 1 + 1 ``fakeram7_256x256``
     - 129 entries
     - 6
   * - 3
     - 256
     - 128
     - 64
     - 1 ``fakeram7_64x256`` + flops, 2,176 bits
     - 33 entries
     - 6
   * - 4
     - 64
     - 32
     - 16
     - flops, 1,632 bits
     - 9 entries
     - 6
   * - 5
     - 16
     - 8
     - 4
     - flops, 408 bits
     - 3 entries
     - 6
   * - 6
     - 4
     - 2
     - 1
     - flops, 102 bits
     - none
     - 2

The macros are the ones the ``sgn_ram_sp`` rule picks for 68-bit words,
half as many words as the delay has samples, 13 in all.

Resampler, ring and replica
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The resampler, the ring and the replica generator are the front of the
acquisition engine. The resampler and the ring run all the time, while the
replica generator works only at the start of a job, when ``sgn_acq_xcorr``
transforms the code frame.

.. list-table::
   :header-rows: 1

   * - unit
     - latency
   * - ``sgn_acq_resampler``
     - a sample leaves 5 cycles after the word that ends it, and
       ``o_restart`` 5 cycles after the restart word
   * - ``sgn_acq_capture``
     - counters, write pointer and newest tag change in the cycle after the
       sample, and ``o_rd_smp`` follows ``i_rd_en`` by ``CAP_RD_LAT`` (2)
       cycles and holds until the next read
   * - ``sgn_acq_codegen``
     - the first replica sample is valid in the cycle after ``i_start`` for
       an LFSR code, and 2 cycles after the first word fetch is taken for a
       memory code

Resampler
^^^^^^^^^

``sgn_acq_resampler`` takes a word in every cycle if need be. Both phase adds
are made in the cycle the word arrives, so each word carries its own
settings and its tag (``rho`` after the add and the carry) down the pipeline,
and a register write applies from the next word taken. The stages are:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - word
     - restart decision, ``theta`` and ``rho`` adds
   * - 1
     - the four mix products, from the carrier table at ``theta[31:28]``
       before the add
   * - 2
     - ``mi`` and ``mq``
   * - 3
     - running sums, cleared after a word with the carry
   * - 4
     - requantizer and output registers

A restart is owed after reset and for as long as ``i_enable`` is low, and the
next word taken pays it. A word with ``i_gap`` restarts on its own. The
restart flag travels down the pipeline with its word, so ``o_restart`` leaves
in stream order. A sample of the old run still in the pipeline therefore
reaches the ring before the restart, and ``o_restart`` never shares a cycle
with ``o_valid``, because a restart word cannot carry. The requantizer rounds
in 17 bits, which holds the rounding term of every shift code, so codes 13 to
15 follow the same formula as 1 to 12.

Ring
^^^^

``sgn_acq_capture`` keeps the 65,536 samples in one ``sgn_ram_sp`` of
16,384 words of 32 bits, with sample address ``a`` in byte ``a mod 4`` of
word ``a / 4``. We do not read and rewrite a word for every sample. The
samples of the word at the write pointer collect in a 32-bit register, and
the word is written whole when its fourth sample arrives, so the RAM sees one
write per four samples and no read while recording. The lanes at and above
the write pointer are still in the RAM, holding the oldest samples of the
ring. A read of that partial word takes the lanes below the write pointer
from the register and the others from the RAM.

* Writes happen only while recording and reads only while frozen, so the
  single port needs no arbiter. Reads are allowed from the cycle after
  ``i_freeze`` (``o_frozen`` high), one per cycle.
* ``i_freeze`` acts in its own cycle. A sample or restart in that cycle is
  not recorded.
* ``i_release`` clears ``u`` and increments the capture number, and recording
  resumes in the next cycle. It must come only while the ring is frozen, and
  never together with ``i_freeze``.
* A restart while recording clears ``u`` and increments the capture number.
  The restart after reset counts too, so the first samples after reset
  belong to capture number 1.
* With ``i_enable`` low, ``u`` is held at zero and nothing is written. The
  write pointer and the frozen state are kept.

Because nothing waits on a read-modify-write, the ring takes a sample in
every cycle, although the resampler at 4.096 MSa/s delivers one about every
90 cycles.

Replica
^^^^^^^

``sgn_acq_codegen`` delivers one sample per cycle while ``i_ready`` is high.
The fraction is kept one step ahead with its carry in a register, so a
consumed sample steps the chip index and the LFSR pair from flops and not
through the 32-bit adder. The LFSR step, the stage mask and the reloads at
chip 0 and at ``reload_idx`` are those of ``sgn_code_gen``. ``o_neg`` is the
chip bit, inverted when ``boc`` is set and bit 31 of the fraction is set.

A memory code is read into a buffer of three 64-bit words. Words are fetched
in order from ``mem_base``, and the fetch returns to ``mem_base`` after word
``len_m1 / 64``, whenever fewer than three words are held or in flight. The
buffer rides over the engines' read-ahead reads (20 cycles of every 64) and
over the short last word of a period. After a word is used up, the two
words left hold at least 65 chips, so for a code of 128 chips or more
``o_valid`` stays high once the first word has arrived, unless host code RAM
writes take nearly every free cycle. A shorter code can leave gaps.
``i_start`` empties the buffer, and a word returning in the start cycle is
dropped because it belongs to the previous code.

Code RAM acquisition port
^^^^^^^^^^^^^^^^^^^^^^^^^

``sgn_code_ram`` and ``sgn_corr_array`` carry a read port for the replica
generator. It takes the cycles that neither an engine read nor a host write
uses, so the engines' schedule is unchanged. The engines take each word in
the cycle after their own read, which leaves the shared read data free for
an acquisition word in any other cycle.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``i_acq_rd``, ``i_acq_addr``
     - read request and word address, taken in a cycle where
       ``o_acq_ready`` is high
   * - ``o_acq_ready``
     - high in a cycle with no engine read and no host write
       (``o_code_wready`` high and ``i_code_we`` low)
   * - ``o_acq_valid``, ``o_acq_data``
     - the word, one cycle after the request was taken, on the read data
       shared with the engines

Frame schedule, accumulator and peak
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sgn_acq_xcorr`` keeps the FFT busy for a whole job. Its frame schedule,
``sgn_acq_sched``, issues one sample per cycle of the frames below, and a
descriptor queue (kind, bin, k, first and last frame of the bin, bank)
tells the output side what each frame leaving the FFT is. With ``M = nbins
x K`` and frame ``j = bin x K + k`` the order is

::

   C  F(0) F(1) I(0) F(2) I(1) ... F(M-1) I(M-2) I(M-1)  Z

.. list-table::
   :header-rows: 1

   * - frame
     - FFT input
     - output
   * - C, code
     - replica from ``sgn_acq_codegen`` as ``(+-127, 0)``, with gaps while it
       has no sample
     - code spectrum RAM at its position
   * - F(j), forward
     - ring samples ``d_(kN+m)`` wiped by the bin NCO
     - product with S, to reorder bank ``j mod 2`` at ``bitrev(position)``
   * - I(j), inverse
     - bank ``j mod 2`` in natural order, as ``(yr, -yi)``
     - power, to ``sgn_acq_accum`` with lag ``bitrev(position)``
   * - Z, zero
     - N zeros
     - discarded

A frame's output leaves the FFT while the next frame enters, so forward
frames run two ahead of inverse frames. While I(j) reads bank ``j mod 2``,
F(j+1) fills the other bank. Frames follow back to back except at three
waits:

* I(j) starts only when bank ``j mod 2`` holds all of F(j)'s products. This
  costs the FFT and product latency before I(0) and I(M-1) and nothing
  elsewhere, because F(j+1) lies between F(j) and I(j).
* The frame after the first inverse frame of bin b > 0 waits until the last
  power value of bin b-1 has been sent and ``i_scan_busy`` is low. That
  frame pushes bin b's first surface into the accumulator. Only position 0
  comes out earlier, and the accumulator holds it in a register.
* A job of one frame (M = 1) places a zero frame between F(0) and I(0),
  because F(0)'s output needs a following frame to leave the FFT.

``o_busy`` rises in the cycle after ``i_start``. It falls when every frame
issued has shown its position 0 at the FFT output and the last power value of
the last bin has been sent. The flush frame's position 0 is the last valid
output of the job (see FFT), so the next job's clear finds the FFT empty.

For the C/A search (N = 4,096, M = 210) the frames take ``422 x 4,096 =
1,728,512`` cycles. Each of the 22 waits adds about 50 cycles: the FFT
latency of 40, the power or product stages and, at a bin gate, the
accumulator's last write before the scan. ``make test-acq_target`` checks
the whole job against the budget of the specification.

Sample pipelines
^^^^^^^^^^^^^^^^

Every kind of input reaches the FFT at the same stage, so frames of different
kinds follow each other without a gap or an overlap. The FFT output cannot
stall, so every stage after it moves on every valid sample.

.. list-table::
   :header-rows: 1

   * - stage
     - input side
     - output side
   * - 0
     - issue: code handshake, bank read, NCO phase
     - FFT output, descriptor taken at position 0
   * - 1
     - ``o_cap_rd``, ``o_cap_addr``, bank data
     - registered, S written (C) or read (F)
   * - 2
     - bank data registered
     - S data, squares (I)
   * - 3
     - ring sample (``CAP_RD_LAT`` = 2)
     - S registered, power sum
   * - 4
     - ring sample registered
     - four 16 x 16 products, power shift and clamp to ``o_pw_*``
   * - 5
     - wipe-off products
     - ``pr`` and ``pi``
   * - 6
     - ``o_fft_valid``, ``o_fft_data``
     - rounding constant added
   * - 7
     -
     - shift and clamp, bank write at ``bitrev(position)``

The bin rate ``w_b`` is built from ``(b - floor(nbins / 2)) x step`` (8 x 32
bits), the centre, four 16 x 16 partial products with ``ACQ_RS_PERIOD`` and
two sums that keep product bits 55:24. A negative ``f_b`` read as unsigned
is 2^32 too large, so ``ACQ_RS_PERIOD`` is subtracted at bit 32. The rate of
bin 0 is computed at the start and that of bin b+1 when bin b's first forward
frame starts, so each is ready a frame early. The NCO phase is zero at the
first sample of a bin and adds ``w_b`` after every forward sample of the bin,
which gives ``psi = j x w_b`` across its K frames.

Accumulator
^^^^^^^^^^^

The surface of a bin sits in one ``sgn_ram_sp`` of 8,192 x 48 bits. Word
``l mod N/2`` holds lag l in bits 23:0 for ``l < N/2`` and in bits 47:24
otherwise. Output positions 2i and 2i+1 of an inverse frame carry lags
``bitrev(2i)`` and ``bitrev(2i) + N/2``, so a word is read for the first lag
of the pair and written after the second:

* The low lag reads its word, except in frame 0 of a bin, and is held in a
  register. The RAM keeps the read data until the next read, so the pair
  may be split by any number of idle cycles.
* The high lag registers the old word, the next stage forms both saturating
  sums, and the stage after writes the word.
* A write is held one cycle when a low lag reads in its slot. Reads never
  come in consecutive cycles and completed pairs are at least two cycles
  apart, so one held write is enough and the stream is taken every cycle.

The scan of a bin is due from the last value of its final frame (lag N-1) and
starts once that frame's last write is done. It reads one lag per cycle from
``ws`` to ``ws + wl - 1`` and presents each value two cycles after its read.
``i_win_start`` and ``i_win_len`` must be the effective window of the
specification, and they are taken when the scan starts. ``o_scan_busy`` is
high from the cycle after the final value until the last read data leave.

Peak
^^^^

``sgn_acq_peak`` searches each window as it streams past, without a second
pass. With p the running peak and W the exclusion half-width, it keeps the
sets below, each as a maximum, a 38-bit sum and a count.

.. list-table::
   :header-rows: 1

   * - set
     - lags
     - update
   * - prefix
     - more than W below the current lag
     - a delay line takes each value at depth W and hands it to the prefix
       W + 1 lags later
   * - before
     - below ``p - W``
     - a copy of the prefix taken when p moves
   * - after
     - above ``p + W``
     - emptied when p moves, and fed from W + 1 lags after p on

The peak moves only on a strictly larger value, which keeps the lowest lag on
ties. After the last lag the second peak is the larger maximum of before and
after, and the noise sum and count are their sums. The best bin takes a
bin's result only when its peak is strictly larger, and bins arrive in
order, so the lowest bin wins ties. After the last bin the two detection
tests run over five stages: 16 x 16 partial products, two stages of sums,
compares split into 27-bit halves, and their combination. ``o_done`` pulses
eight cycles after the last lag of the last bin, and ``o_result`` is loaded
with it and held until the next ``o_done``.

Memories and checks
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - instance
     - shape
     - placed on
     - access
   * - code spectrum, ``u_xcorr.u_spec``
     - 16,384 x 32 (``fft_word_t``)
     - 8 ``fakeram7_2048x39``
     - written by the code frame's output, read by forward outputs
   * - reorder banks, ``u_xcorr.g_bank[b].u_bank``
     - 2 x 16,384 x 32
     - 8 ``fakeram7_2048x39`` per bank
     - written by forward outputs, read by inverse inputs, never both in one
       cycle
   * - surface, ``u_accum.u_ram``
     - 8,192 x 48
     - 8 ``fakeram7_2048x39``
     - pair reads and writes, then the scan
   * - descriptor queue, ``u_xcorr.u_frames`` (``sgn_fifo``)
     - 4 x 15
     - flops
     - at most two frames between the FFT input and output

A 4,096-point job uses words 0 to 4,095 of each RAM and 2,048 words of the
surface. The assertions at the end of the modules check that the descriptor
queue neither overflows nor underflows, that a bank is never read and
written in one cycle or completed twice before it is read, that an inverse
frame starts only on a complete bank, that accumulation and the scan never
overlap, that the pairs arrive low lag first, that at most one write is
held, and that the frame counts are complete when a job ends.

Jobs and results
~~~~~~~~~~~~~~~~

``sgn_acq_ctrl`` runs one job at a time. It takes the job from
``sgn_acq_queue`` (host queue and narrow requests), gets the ring into the
state the job needs, starts the correlator and the peak search, and then
computes the arm in ``sgn_acq_arm``, sends it and presents the record. Every
step of the sequence is a state of one machine, and the ring pulses, the
start and the arm valid are decoded from its register.

.. list-table::
   :header-rows: 1

   * - state
     - action
     - next
   * - ``S_IDLE``
     - take a job when ``ENABLE`` is set and the queue offers one
     - ``S_FETCH``
   * - ``S_FETCH``
     - load the job, or drop a stale request
     - ``S_PREP`` or ``S_IDLE``
   * - ``S_PREP``
     - register L, ``ws`` and ``wl``, clear the flags
     - ``S_DECIDE``
   * - ``S_DECIDE``
     - frozen with ``u >= L`` and ``reuse``: ``REUSED``. Frozen otherwise:
       release, ``WAITED``. Recording with ``u >= L``: freeze. Recording
       otherwise: ``WAITED``
     - ``S_LATCH``, ``S_RELEASE``, ``S_FREEZE`` or ``S_WAIT``
   * - ``S_RELEASE``
     - release pulse
     - ``S_WAIT``
   * - ``S_WAIT``
     - wait until the recording ring holds L unbroken samples
     - ``S_FREEZE``
   * - ``S_FREEZE``
     - freeze pulse
     - ``S_LATCH``
   * - ``S_LATCH``
     - check ``u >= L`` on the frozen ring and register the data of the job
     - ``S_START``, or ``S_WAIT`` if the check fails
   * - ``S_START``
     - start pulse to ``sgn_acq_xcorr`` and ``sgn_acq_peak``
     - ``S_RUN``
   * - ``S_RUN``
     - wait for the peak result and for the correlator to go idle
     - ``S_ARM``
   * - ``S_ARM``
     - arm arithmetic, then the tag check
     - ``S_SEND`` or ``S_REC``
   * - ``S_SEND``
     - ARM on the arbiter's sequencer port until it is accepted
     - ``S_REC``
   * - ``S_REC``
     - load the record once the output register is free
     - ``S_IDLE``

The freeze is a registered pulse, so the ring may record one more sample
after the decision. The data of the job are therefore taken in ``S_LATCH``
from the frozen ring, not from the cycle of the decision: the base address
``wptr - L`` of ``d_0``, the tag ``(n_last, rho_last)`` of the newest sample
and the capture number. ``ACQ_RS_PERIOD``, ``ACQ_IF`` and ``TLP_AID_L1`` are
copied in the same cycle, and the correlator and the arm use the copies, so a
register write during the job cannot split it between two settings. A
time-lost that lands in the freeze cycle clears the count, and the count is
checked again in ``S_LATCH`` for that reason. From ``S_FREEZE`` to the arm
decision the control watches the time-lost flag of the word tap, delayed in
``sgn_acq`` so that it meets its own resampler restart, and a time-lost in
that window withholds the arm. A fresh job with
enough samples starts six cycles after it is taken, and a reused one five.

The job ends when its record is loaded. If the request map or the queue is
non-empty in that cycle the ring stays frozen, and otherwise it is released
in the next cycle. A stale request dropped in ``S_FETCH`` with nothing else
waiting also releases it. ``ACQ_STATUS.BUSY`` is high from ``S_PREP`` to the load.

Host queue and narrow requests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The host queue is eight entries in flops, each a job (465 bits) with its
cycle stamp (33 bits), 3,984 bits in all. A push clamps K and the bin count,
takes the tag from the channel state and clears ``narrow``. A push to a full
queue is refused and counted, and ``o_full_pulse`` follows it by a cycle.

A narrow request sets its channel's bit in the 60-bit map and writes the job,
with its channel, tag and stamp, to a request table of 60 x 498 bits in
``sgn_ram_2p``. The table sits on eight ``fakeregfile_64x64`` and is written
by 64-bit lanes with every lane enabled. A request of a channel whose bit is
set overwrites the entry, which is how a new request replaces an old one. A
host ASSIGN, ARM or STOP accepted for a channel clears its bit in the same
cycle (``sgn_top`` forms the clear from the accepted command), so a request
and such a command for one channel in one cycle leave the bit clear.

Requests are taken in round-robin order. Two priority encoders run side by
side, one over the bits above the channel taken last and one over the whole
map, and a registered mask selects the first when it finds a bit. The take
reads that channel's entry. A request written or cleared for the picked
channel holds the take back for one cycle. This avoids a read and a write of
one table address in one cycle, and it lets a clear win. When requests and
queued jobs both wait, the source not taken last is offered. The entry's tag is
compared with the channel state as it leaves the table, in the cycle after
the take, and a stale request goes back to ``S_IDLE`` with no record.

Arm arithmetic
^^^^^^^^^^^^^^

``sgn_acq_arm`` computes the Doppler ``f`` of the best bin, the target, the
period and the two rates on one unsigned 32 x 32 multiplier. The multiplier
registers its operands, then the four 16 x 16 partial products, and sums
them in three stages of one 32-bit add each. A signed multiplicand (the
Doppler) takes the other operand off the high word in a last stage, so a
product can be read six steps after it is issued. Only the bin offset times
``step`` is signed by signed, and only its low word is used.

.. list-table::
   :header-rows: 1

   * - step
     - multiplier
     - adders
   * - 0 (start)
     - none
     - bin offset ``b - floor(nbins / 2)``, ``L - p``, low word of
       ``n_last + 1``
   * - 1
     - bin offset x ``step``
     - high word of ``n_last + 1``
   * - 2
     - ``rho_last x ACQ_RS_PERIOD``
     - none
   * - 3
     - ``(L - p) x ACQ_RS_PERIOD``
     - none
   * - 7
     - none
     - ``f = center + product``
   * - 8
     - ``f x per_aid``
     - carrier rate ``ACQ_IF + f``
   * - 9
     - ``f x TLP_AID_L1``
     - none
   * - 10 to 12
     - none
     - target, low and high words
   * - 14, 15
     - none
     - period, low word and top byte
   * - 15
     - none
     - code rate ``code_rate0 + ((f x aid) >>> 32)``

The results are held from the done pulse, 17 cycles after the start
(``a_done_after_start``), until the next job. The record carries ``f``, the
target and the period of every job, detected or not.

Arm and tag
^^^^^^^^^^^

The tag is compared with the channel state in the cycle the arm arithmetic
finishes. A job with ``arm_en`` whose channel tag has moved on carries
``STALE`` whether or not it was detected, and sends nothing. A channel
number of 60 to 63 has no tag and is treated as stale, so the arbiter never
sees it. Otherwise a detected job raises the ARM with ``code_ofs`` zero and
holds it until the arbiter accepts it, and ``ARMED`` is set then. The valid
is never withdrawn, because the arbiter requires a waiting command to stay.
A host ASSIGN, ARM or STOP accepted while the arm waits makes the arbiter
discard it on its own tag check, and the record still shows ``ARMED``.

Records and job time
^^^^^^^^^^^^^^^^^^^^

The record is built from the job, the peak result and the arm outputs, and
is loaded into an output register that holds it until ``i_rec_pop``, as in
the measurement latch. A record still held when the next job ends keeps
that job in ``S_REC``, so no record is lost. The copy behind
``ACQ_RESULT0`` to ``ACQ_RESULT15``, ``ACQ_JOBS_DONE`` and the done pulse
change in the cycle the record is presented.

Every push and request is stamped with a 33-bit cycle counter, and the job
time is a 33-bit difference, exact below 2^33 cycles. Each queue entry, table
entry and the running job also count the 2^31-cycle boundaries the counter
passes after the stamp, up to three. Three boundaries mean more than 2^32
cycles, and the time then saturates. The difference is taken in two
registered stages from a second counter that runs three cycles ahead of the
stamp counter, so the value loaded is the time at presentation.

.. list-table::
   :header-rows: 1

   * - status field
     - source
   * - ``queued``, ``push_drop``, ``req_map``
     - ``sgn_acq_queue``
   * - ``busy``, ``jobs_done``
     - ``sgn_acq_ctrl``
   * - ``frozen``, ``cap_num``, ``unbroken``
     - ``sgn_acq_capture``

Cases the specification leaves open are resolved as follows:

* A stale request dropped at the end of a job leaves the ring frozen, because
  the request was waiting when the job ended. The next job then reuses the
  frozen data if they are long enough.
* A job waiting for samples while ``ENABLE`` is clear keeps waiting, because
  ``u`` stays 0. It starts after ``ENABLE`` is set again.
* A push or a request in the cycle the record is loaded does not count as
  waiting, so the ring is released.

Memories
--------

Every array above 4,096 bits sits behind one of two RAM wrappers, which place
it on the ASAP7 memory macros. Smaller arrays stay in flops inside the same
wrappers. A wrapper picks the macro that needs the fewest instances, and of
those the one with the least capacity, and tiles it in depth and width. The
unused words and columns of the last tile are never read.

.. list-table::
   :header-rows: 1

   * - wrapper
     - ports
     - macros
     - read data
   * - ``sgn_ram_sp``
     - ``i_en``, ``i_we``, ``i_addr``, ``i_wdata``, ``o_rdata``
     - ``fakeram7_*``, one port, no write mask
     - in the cycle after a read, held through writes and idle cycles
   * - ``sgn_ram_2p``
     - ``i_re``, ``i_raddr``, ``o_rdata``, ``i_we``, ``i_waddr``,
       ``i_wdata``, ``i_wmask``
     - ``fakeregfile_*``, one read and one write port, lane mask
     - in the cycle after ``i_re``, held until the next read

The liberty files give the macro output a clock arc on every edge and a value
only after a read, so a macro never holds its data. Each wrapper therefore
keeps the last word read in a hold register of its own width. The register
files also leave a read of the word written in the same cycle undefined, so
``sgn_ram_2p`` asserts that it never happens, on flops as well as on macros.
A write mask bit of one writes that bit. The liberty files give the macro
mask no polarity, so this is an assumption, and it must be confirmed against
the macro views before tape-out.

The write mask of ``sgn_ram_2p`` has one bit per lane of ``LANE_W`` data
bits, and a partial last lane covers the top bits of the word. The default
of 1 gives a bit mask. Synthesis does not buffer the load of macro pins, so
a lane bit must never drive the mask pins of a wide field directly. When
``LANE_W`` is a multiple of the macro width, each lane bit gates the write
enables (``wen_in``) of its own tile columns and every mask pin is tied
high. The padding columns of the last tile are then written with zeros. Any
other ``LANE_W`` is spread to the mask pins bit by bit, which is intended
for narrow fields only. On flops the lane bits are spread to a bit mask.

.. list-table::
   :header-rows: 1

   * - instance
     - shape
     - placed on
     - access
   * - code RAM, ``u_corr_array.u_code_ram.u_ram`` (``sgn_ram_sp``)
     - 2048 x 64
     - 2 ``fakeram7_2048x39`` side by side
     - ``sgn_code_ram`` reads engine e's word w at read-ahead cycle
       ``CODE_RD_CYCLE0 + 2e + w``, and the word is on the broadcast bus in
       the next cycle. Host writes from ``sgn_regs`` take the other cycles,
       and acquisition reads the cycles that a host write leaves free.
   * - dump queue, ``u_dump_collect.g_bank[b].u_ram`` (``sgn_ram_sp``)
     - 2 banks of 32 x 437 (``dump_t``)
     - 2 ``fakeram7_64x256`` per bank
     - ``sgn_dump_collect`` writes a popped dump one cycle after the pop,
       even entries to bank 0 and odd entries to bank 1. A prefetch read of
       the other bank can share that cycle, and its word reaches the head or
       skid register in the next cycle.
   * - block buffers, ``u_block_seq.u_block_buf.g_buf[n].u_ram``
       (``sgn_ram_sp``)
     - 3 x 64 x 22 (``cond_smp_t``)
     - flops
     - ``sgn_block_seq`` writes each conditioned sample at its block offset
       as it arrives. The slot schedule reads one sample per cycle, two
       cycles ahead of the slot bus.
   * - loop state, ``u_tlp.u_state_ram`` (``sgn_ram_sp``)
     - 60 x 756
     - 3 ``fakeram7_64x256`` side by side
     - see Loop processor
   * - measurement RAM, ``u_meas_latch.u_ram`` (``sgn_ram_2p``)
     - 128 x 231
     - 4 ``fakeregfile_128x64`` side by side
     - see Measurement latch
   * - engine command RAM,
       ``u_corr_array.g_engine[e].u_engine.u_cram.u_ram`` (``sgn_ram_2p``)
     - 8 x 721 (``cmd_row_t``, 12 lanes of 64 bits, rows 6 and 7 unused)
     - 12 ``fakeregfile_64x64`` side by side, one per lane
     - The arbiter's group writes reach it through the array, one group per
       cycle on the lanes of the group and never in the read-ahead cycle.
       The engine reads the row of ``i_ra_slot`` in that cycle (see
       Correlator array).
   * - engine generation groups,
       ``u_corr_array.g_engine[e].u_engine.u_cram.u_gen_ram``
       (``sgn_ram_2p``)
     - 6 x 9 (``chan_gen_t``)
     - flops
     - Written and read as the command RAM.
   * - engine context RAM,
       ``u_corr_array.g_engine[e].u_engine.u_ctx.u_ram`` (``sgn_ram_2p``)
     - 96 x 64 (16 words per channel)
     - 1 ``fakeregfile_128x64``
     - The engine reads one word per cycle on the read-ahead schedule and
       writes whole words at fixed positions of the run (see Correlator
       array).

The behavioural models of the macros are in ``dv/macros`` and are listed in
``dv/macros/macros.f``. They carry the macro names and liberty pins, and their
output is unknown after every edge that is not a read, during a write and on a
register file collision. Every simulation and lint reads them next to
``rtl/sgn_top.f``, while synthesis takes the macros from their LEF and
liberty files (``SGN_MACROS`` in ``syn/config.mk``). ``make elab`` blackboxes
them. ``make test-ram`` runs every wrapper shape of the design, one shape on
each macro, one tiled in depth and width, and lane masks on flops, on whole
tile columns and spread to the mask pins, each against a reference array. It
also checks the read latency and the missing hold of every model.
