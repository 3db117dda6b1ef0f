.. ----------------------------------------------------------------------------
.. cube_write.rst : AXI4 write manager of the frame processor
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Cube Writer
=======================

:Release: 1.2

1 Design
========

``hrs_cube_write`` is the AXI4 write manager of the frame processor. It
takes the cell buffer's beat stream (row header, cells, power row, rows in
ascending order) and writes it as INCR bursts of at most 16 beats that never
cross a 4 KB boundary. A burst is closed once all its beats are held, so
its W data is offered from the cycle its address is offered and never waits
for ``m_axi_awready``. The unit is built from the parts below.

==================  ============================================================
part                job
==================  ============================================================
burst former        tag register, addresses of every beat, burst boundaries
beat queue          64 beats of 256 bits, a 1R1W register file behind
                    ``hrs_fifo``
burst queue         16 closed bursts, pushed three cycles after their last
                    beat
issue register      the burst taken from the burst queue, one cycle ahead of
                    the AW register
address register    the AW channel
data register       the W channel
W queue             the length of every burst offered and not yet written (8)
response queue      address, copy and job-last flag of every burst offered
                    and without its response (8)
==================  ============================================================

2 Operation
===========

2.1 Addresses
-------------

A row's header and cells form one region of 1 + V N_c / 4 beats from
ROW_BASE + r x ROW_STRIDE, and its power row a region of ceil(N_c / 8)
beats from POWER_BASE + r x POWER_STRIDE, the bases and strides taken with
bits 4 to 0 cleared. N_c, the number of cells in a row, is N_D in plain and
TDM mode and N_D / B in DDMA mode (Harar-RSP Frame Processor Interface
Datasheet, section 2.2). The first beat of a region is a header beat or a power beat, and
``region_last`` marks the last beat. The start of a region of row 0 is the
base of its copy's job. The start of the region of row r + 1 is kept as a
running sum, the start of row r plus the stride, one per copy and region
kind, so the unit has no multiplier. The bound checker asserts that the
rows of a copy arrive as 0, 1, 2 and so on.

2.2 Bursts
----------

Every beat enters the beat queue as it is taken, and its tag is registered
and worked on in the next cycle. A burst opens at the first beat of a
region or after a closed burst, and closes on the beat that is the
sixteenth of the burst, the last of its region, or the last of a 4 KB page.
The closed burst (beat address, length, copy and whether it holds the job's
last beat) enters the burst queue three cycles after its last beat was
taken (the tag register and a two-stage delay line), which is the time the
beat queue takes to show a pushed beat at its output, so every beat of a
burst is readable when its address is offered.

``write_cell_ready`` is high while the beat queue is not full and the burst
queue holds at most 11 bursts. The margin covers the bursts that are still
in the tag register and the delay line and the one the taken beat may
close.

2.3 Address and data channels
-----------------------------

Every AXI4 output is a flip-flop or a constant. A burst leaves the burst
queue into the issue register when that register is free or moves on, and
the W and response queues are not full. Its length enters the W queue in
the same cycle, and the burst moves into the AW register one cycle later,
when the AW register is empty or its burst is taken. The W register loads a
beat when the W queue and the beat queue both hold one and the register is
empty or its beat is taken, so ``m_axi_wvalid`` rises in the cycle in which
``m_axi_awvalid`` rises, or earlier when the AW channel is stalled, unless
an earlier burst's data is still being written. W beats leave the beat queue
in order, and ``m_axi_wlast`` is set on the counted last beat of each burst.
At most eight bursts are outstanding, from the issue register to their
response.

2.4 Responses
-------------

``m_axi_bready`` is set on the first clock edge after reset. Responses
come in order, so each is matched with the oldest entry of the response
queue. A response other than
OKAY gives, one cycle later, ``write_regs_err_valid`` with a BRESP record
(code 4, the job's ID and the burst's byte address), ``write_regs_bresp``
and ``write_job_error`` with the copy. The response of a burst that holds the
job's last beat gives ``write_job_done`` with its copy one cycle later, and
every earlier burst of the job has its response by then.

3 Interfaces
============

The ports other than the AXI4 write channels of the Frame Processor
Interface Datasheet and the boundary of the Frame Processor Design are
listed below.

=========================  =====  ======================  =========================================
signal                     dir    type                    meaning
=========================  =====  ======================  =========================================
job_run                    in     hrs_job_run_t [2]       bases and strides of each copy, job ID
write_regs_err_valid       out    logic                   one BRESP record
write_regs_err             out    hrs_frame_err_rec_t     the record
write_regs_bresp           out    logic                   CNT_BRESP increment and BRESP interrupt
=========================  =====  ======================  =========================================

4 Storage and timing
====================

The storage of the unit is listed below.

==================  ========  ========  =========================================
storage             entries   bits      contents
==================  ========  ========  =========================================
beat queue          64        256       beats, four 64 x 64 register files
burst queue         16        33        beat address, length, copy, job last
W queue             8         4         burst length
response queue      8         33        beat address, copy, job last
region starts       4         27        next row and power row of each copy
==================  ========  ========  =========================================

Every path from a flop to a flop has at most one 27-bit adder, and every
output is driven from a flop, except ``write_cell_ready``, which is logic of
flops.

5 Verification
==============

The bound checker ``hrs_cube_write_checker`` asserts that AWLEN is at most
15 and equals the length the burst queue gave, that no burst crosses 4 KB,
that AWVALID and the burst stay stable until AWREADY, that WLAST comes on
the counted last beat of each burst, that W is offered whenever an address
is offered whose data is not all written, that a burst's beats follow each
other without a gap, that at most eight bursts are outstanding, that no
response comes before the address and the last beat of its burst, that
BREADY is high from the first clock edge after reset, and that the input
stream gives rows 0, 1, 2 and so on per copy, each as a row region and a
power region, with the job's last beat at the end of a power row. The FIFO checker
of ``hrs_fifo`` covers the four queues.

The unit tests send six jobs on two copies (N_D = 512 first, then sizes 16
to 512, rows and strides at random, bases anywhere in the 32-bit space and
one job's rows across an error range) through the unit, against an AXI
memory model that answers SLVERR for a burst with a beat in the error
range. A Python reference of the Frame Processor Interface Datasheet,
section 4, gives every burst's address and length, the memory image and the
error records, and the testbench compares them, the memory written and the
job done pulses, each of which must follow the response of its job's last
burst. The tests are listed below.

=========================  =====  ===================================================
test                       build  memory and input
=========================  =====  ===================================================
axi_write_large            large  30% AW, W and B stalls, 20% input gaps
axi_write_small            small  the same
axi_write_fast             large  no stalls and no input gaps, at least 90% of the
                                  cycles from the first beat to the last take a beat
=========================  =====  ===================================================
