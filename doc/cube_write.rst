.. ----------------------------------------------------------------------------
.. cube_write.rst : AXI4 write manager of the frame processor
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Cube Writer
=======================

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
burst former        addresses of every beat, burst boundaries
beat queue          64 beats of 256 bits, a 1R1W register file behind
                    ``hrs_fifo``
burst queue         16 closed bursts, pushed three cycles after their last
                    beat
address register    the AW channel
W queue             the length of every burst offered and not yet written (8)
response queue      address, copy and job-last flag of every burst offered
                    and without its response (8)
==================  ============================================================

2 Operation
===========

2.1 Addresses
-------------

A row's header and cells form one region of 1 + V N_D / 4 beats from
ROW_BASE + r x ROW_STRIDE, and its power row a region of N_D / 8 beats from
POWER_BASE + r x POWER_STRIDE, the bases and strides taken with bits 4 to 0
cleared. The first beat of a region is a header beat or a power beat, and
``region_last`` marks the last beat. The start of a region of row 0 is the
base of its copy's job. The start of the region of row r + 1 is kept as a
running sum, the start of row r plus the stride, one per copy and region
kind, so the unit has no multiplier. The bound checker asserts that the
rows of a copy arrive as 0, 1, 2 and so on.

2.2 Bursts
----------

A burst opens at the first beat of a region or after a closed burst, and
closes on the beat that is the sixteenth of the burst, the last of its
region, or the last of a 4 KB page. Every beat enters the beat queue as it
is taken. The closed burst (beat address, length, copy and whether it holds
the job's last beat) enters the burst queue three cycles later, which is the
time the beat queue takes to show a pushed beat at its output, so every beat
of a burst is readable when its address is offered.

``write_cell_ready`` is high while the beat queue holds at most 62 beats and
the burst queue at most 11 bursts. The margins cover a beat taken in the
cycle before a push and the bursts that are still in the three-cycle delay.

2.3 Address and data channels
-----------------------------

A burst is offered when the burst queue holds one, the address register is
empty or its burst is taken in that cycle, and the W and response queues are
not full. Its length enters the W queue in the same cycle, so
``m_axi_wvalid`` rises in the cycle in which ``m_axi_awvalid`` rises unless
an earlier burst's data is still being written. W beats leave the beat
queue in order, and ``m_axi_wlast`` is set on the counted last beat of each
burst. At most eight bursts are outstanding, from their offer to their
response.

2.4 Responses
-------------

``m_axi_bready`` is high outside reset. Responses come in order, so each is
matched with the oldest entry of the response queue. A response other than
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
output is driven from a flop or a queue's registered output, except
``write_cell_ready``, which is logic of flops.

5 Verification
==============

The bound checker ``hrs_cube_write_checker`` asserts the AW and W rules
(AWLEN at most 15, no 4 KB crossing, AWVALID and the burst stable until
AWREADY),
WLAST on the counted beat of each burst, that W is offered whenever an
address is offered and no earlier burst's data is pending, that at most
eight bursts are outstanding, that responses never outnumber addresses, and
the row order of each copy.

The unit test ``axi_write`` sends jobs of random sizes through the unit on
the small and large builds against an AXI memory model with random AW, W
and B stalls and error responses on chosen bursts. A Python reference of
the Frame Processor Interface Datasheet, section 4, gives the bursts, their
addresses and the memory image, and the test checks every burst, the
memory written, the error records and that ``write_job_done`` comes after
the last response of each job.
