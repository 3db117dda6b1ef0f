.. ----------------------------------------------------------------------------
.. frame_regs.rst : registers of the frame processor
.. ----------------------------------------------------------------------------

==========================
Harar-RSP Frame Registers
==========================

:Release: 1.2

1 Design
========

``hrs_frame_regs`` is the APB4 subordinate of the frame processor. It holds
the register map of the Harar-RSP Frame Processor Interface Datasheet,
section 6, the job and completion queues, the error log, the counters, the
interrupt and the two Doppler window banks. Its parameters are
``N_CHANNELS`` and ``N_LANES``, which only the BUILD register reads. It is
built from the modules below.

=====================  ======================================================
module                 contents
=====================  ======================================================
hrs_frame_regs         access phase, decode, refusals, read data, staging
                       registers, flush count, interrupts, counters, window
                       banks
hrs_frame_regs_log     job queue, completion queue, error log
=====================  ======================================================

1.1 Ports
---------

The ports are listed below. The unit boundaries are those of the Harar-RSP
Frame Processor Design, and only the ports outside them are given one by
one.

========================  =====  ======  =========================================
port                      dir    width   meaning
========================  =====  ======  =========================================
clk                       in     1       clock
rst_n                     in     1       asynchronous reset, active low, from the
                                         reset synchronizer
apb_*                     both           APB4 port of the interface datasheet
irq                       out    1       level interrupt, from a flop
job sequencer boundary    both           section 2.1 of the design
turn_regs_win_addr        in     10      section 2.4 of the design
regs_turn_win_coef        out    18      section 2.4 of the design
fetch_regs_*              in             records and RRESP events, section 2.6
write_regs_*              in             records and BRESP events, section 2.6
========================  =====  ======  =========================================

2 Access
========

Every access completes in its access phase with ``apb_pready`` high.
``apb_pready`` comes from a flop that reset clears and the first clock after
reset sets, so an access started in reset or in the first cycle after it
waits and then completes normally. The write data is registered in the
setup phase and every write takes that copy, as in the range processor's
register file.

The address, the direction and whether the strobes are all ones are
registered too, in every selected cycle before the one that completes the
access, and the access phase decodes only these copies. APB holds them
from the setup phase, so the copies equal the bus when the access
completes, and an access whose setup phase fell in reset loads them again
in its wait state. The bus inputs then reach no register enable, and the
read multiplexer starts from flops. ``apb_prdata`` is the register value in
the access phase of a read of a mapped address, and zero otherwise.

The refusals are listed below. A refused access completes with
``apb_pslverr`` high and changes nothing.

========================  ====================================================
access                    refused when
========================  ====================================================
any access                the address is unmapped or not word aligned
any write                 ``apb_pstrb`` is not all ones
write of an RO register   always
JOB_PUSH                  four jobs are queued and none leaves in that cycle
CPL_POP, ERR_POP          the queue is empty, even with a push in that cycle
WIN_DATA write            the bank selected by WIN_ADDR is in use
========================  ====================================================

The refusals of the address and the strobes gate every write. Those that
read queue state gate only the strobe of their own register, and a pop of
an empty queue is also dropped by the queue, so ``job_regs_pop`` reaches
only the job queue's push and ``apb_pslverr``.

Every refused JOB_PUSH write adds one to CNT_JOB_REFUSED, whether the
queue was full or the strobes were not all ones. The staging registers keep
only their fields, so reserved bits read zero. Reads of the WO registers
(CTRL, JOB_PUSH, CPL_POP, ERR_POP, WIN_DATA) return zero.

2.1 Slot table
--------------

JOB_SLOTS0 and JOB_SLOTS1 stage the slot table ``slot_tx`` of
``hrs_job_t``, 4 bits a slot. Reset loads SLOT_TX[t] = t, so both registers
read their datasheet values (0x76543210 and 0x0000BA98) before the host
writes them. Like the other staging registers they are not checked when
written. The job sequencer checks the table when the job reaches the head
of the queue. The fields are listed below.

============  ======  =================================================
register      bits    field
============  ======  =================================================
JOB_SLOTS0    31:0    ``slot_tx[7:0]``, slot t in bits 4t + 3 to 4t
JOB_SLOTS1    15:0    ``slot_tx[11:8]``, slot 8 + i in bits 4i + 3 to 4i
JOB_SLOTS1    31:16   reserved, read zero
============  ======  =================================================

The table travels with the job through the queue, so a write after a
JOB_PUSH changes only later jobs. The reset value is kept across jobs,
which makes a plain host that never writes the table see the identity.

3 Queues and Error Log
======================

3.1 Queues
----------

The job and completion queues are ``hrs_fifo`` instances in flops, whose
head is visible in the cycle after a push. Each takes a push in the cycle
its head is removed, even when full. The queues are listed below.

===========  =====  ===============  ==============================================
queue        depth  entry            overflow
===========  =====  ===============  ==============================================
jobs         4      hrs_job_t        JOB_PUSH refused, CNT_JOB_REFUSED
completions  4      hrs_job_cpl_t    record lost, CNT_CPL_LOST, CPL_OVF logged
error log    16     record           record lost, CNT_LOG_LOST, ERR_STATUS bit 8,
                                     LOG_OVF
===========  =====  ===============  ==============================================

A JOB_PUSH takes the staged fields and the written ID. The job sequencer
pops the head with ``job_regs_pop``, which also makes room for a push in
the same cycle.

3.2 Flush
---------

A CTRL write with FLUSH set loads a flush count with the jobs queued in
that cycle, less one when ``job_regs_pop`` removes the head in the same
cycle. ``regs_job_flush`` is high while the count is nonzero, and every
pop lowers it by one. The job sequencer removes the head with a FLUSHED
completion in every cycle in which it is high, so a job started in the
cycle of the write stays, and jobs pushed later are not removed.

3.3 Error log
-------------

The log is a 16-entry circular buffer of flops that takes up to four
records per cycle. It is not an ``hrs_fifo``, because the job sequencer,
the fetch and the writer can each give a record in the same cycle and
their records have no ready. The records of one cycle are written in the
order below.

=====  =================  =====================================================
order  source             records
=====  =================  =====================================================
1      registers          CPL_OVF of a completion lost in the previous cycle
2      job sequencer      REJECT, MISSING
3      cube fetch         RRESP
4      cube writer        BRESP
=====  =================  =====================================================

A lost completion is logged one cycle after the push that lost it, because
the loss depends on a CPL_POP of the same cycle. It is written first in that
cycle, as the interface datasheet orders CPL_OVF ahead of the units. The
record carries the job ID and the job's FRAME as detail.

With h records held and a pop in the cycle, 16 - h + 1 slots are free,
else 16 - h. The records of the cycle take the free slots in order, and
the rest are lost. The extra slot of a pop is always the head entry, so
the slots are found from the 16 - h free without the pop. A record that
lands on the head is taken into a park register in any case, and is
written to the head entry in the next cycle when the pop freed it. That
entry is then the newest of a full log, which neither a record nor a read
of ERR_HEAD reaches in that cycle, so the delay is not seen by the host.
The pop therefore reaches only the counts, the pointers and one flag, and
no entry's write enable. Each lost record adds one to CNT_LOG_LOST, and any loss
sets LOG_OVF. ERR_STATUS bit 8 reads LOG_OVF itself, so it clears when a
write of IRQ_STATUS clears LOG_OVF, unless a record is lost in the same
cycle. ERROR is set when any record is written.

4 Counters and Interrupts
=========================

Every counter is 32 bits and wraps. The increments of a cycle are
registered and added one cycle later, so a counter shows an event two
cycles after it. The sources are listed below.

=================  ======================================================
counter            incremented by
=================  ======================================================
CNT_JOBS           ``job_regs_count.job_done``
CNT_JOB_REFUSED    a refused JOB_PUSH
CNT_REJECTED       ``job_regs_count.rejected``
CNT_FLUSHED        ``job_regs_count.flushed``
CNT_MISSING        ``job_regs_count.missing``, the count at once
CNT_RRESP          ``fetch_regs_rresp``
CNT_BRESP          ``write_regs_bresp``
CNT_CPL_LOST       a completion that finds the queue full without a pop
CNT_LOG_LOST       the records lost in the cycle, 0 to 4
=================  ======================================================

IRQ_STATUS bits are set one cycle after their events and cleared by
writing one. An event in the cycle of a clearing write leaves its bit set.
``irq`` is a flop loaded with the OR of the next IRQ_STATUS and IRQ_ENABLE
values, so it changes in the same cycle as the bits. JOB_DONE is set by
``job_regs_irq_done`` whether or not the completion queue took the record.
The events are listed below.

===========  ==================================================
bit          event
===========  ==================================================
JOB_DONE     ``job_regs_irq_done``
ERROR        a record written to the error log
LOG_OVF      a record lost
RRESP        ``fetch_regs_rresp``
BRESP        ``write_regs_bresp``
REJECT       ``job_regs_count.rejected``
===========  ==================================================

5 Window Banks
==============

Each bank is a 512 x 18 one-port RAM behind ``hrs_ram_sp``, which maps it
to macros. The host writes a bank through WIN_DATA, and the corner turn
reads with ``turn_regs_win_addr``, bit 9 the bank and bits 8:0 the index,
and gets the entry on ``regs_turn_win_coef`` one cycle later. A bank is
read only while it is in use and written only while it is not, so the two
never meet on one RAM. The turn's address has no valid, and a bank in use
is read in every cycle.

A bank is in use while ``job_regs_win_claim`` shows it, which the job
sequencer raises in the start cycle of a job that names the bank and lowers
in the cycle after the job's completion record is pushed, whether or not the
completion queue keeps the record. STATUS bits 13:12 show it. A refused
WIN_DATA write leaves the index unchanged. The banks are not reset and no
register reads them.

6 Checker
=========

``hrs_frame_regs_checker`` is bound to every instance. It asserts that
``apb_pready`` and ``irq`` are low in reset and that no access completes
there, that ``apb_pslverr`` only ends an access, that read data is zero
outside a selected read, that the master holds a waiting access, that the
registered address, direction and strobes equal the bus when an access
completes, that the queues stay within their depths, that every pop and
push follows its rule, that a pushed job carries the staged slot table,
that a window bank in use is never written and that ``irq`` follows status
and enable.

``hrs_frame_regs_log_checker`` is bound to every error log. It asserts that
a parked record is written only to a full log, to its newest entry and never
to the head, and never in the same cycle as a new record to the same entry.
It covers a parked write.
