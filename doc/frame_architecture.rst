.. ----------------------------------------------------------------------------
.. frame_architecture.rst : frame processor units and their boundaries
.. ----------------------------------------------------------------------------

==================================
Harar-RSP Frame Processor Design
==================================

:Release: 1.2

1 Design
========

The frame processor is split into the units below. Each has its own design
document. The types named here are those of ``hrs_frame_pkg``.

=====================  ==================================================================
module                 job
=====================  ==================================================================
``hrs_frame_regs``     APB4 registers, job queue (4), completion queue (4), error log
                       (16), counters, Doppler window banks, interrupt
``hrs_frame_job``      job checks, start rule, header pass results (chirp table, one copy
                       per job in flight), frame exponent, tile plan, completion
``hrs_cube_fetch``     AXI4 read manager for the header pass and the tiles
``hrs_corner_turn``    two tile halves, alignment and bin peak on write, block-order
                       read, zero fill, normalization and Doppler window
``hrs_fft``            the range FFT engine in fixed mode, 16 to 512 points
``hrs_tdm_rotate``     TDM slot phase rotation of every Doppler bin
``hrs_cell_buffer``    two row halves, row peak, cell-order read, power, DDMA band
                       choice, row header
``hrs_cube_write``     AXI4 write manager for row headers, cells and power rows
``hrs_frame_top``      reset synchronizer and the wiring of the units
=====================  ==================================================================

Data moves as follows. The job sequencer takes the head job from the
registers, checks it and starts it. The cube fetch reads the chirp headers
and hands them to the job sequencer, which fills the job's chirp table and
computes its frame exponent. The job sequencer then issues the tiles of the
job to the cube fetch. The cube fetch reads each tile into a free half of
the tile buffer, tagging each beat with its chirp, channel, beat and shift,
and marks the tile complete after its last beat. The corner turn reads a
complete half one range bin at a time and feeds the Doppler FFT, whose
output passes the TDM rotation. The cell buffer collects each row, chooses
the DDMA bands, and the cube writer writes it. When the cube
writer has every response of the job's last row, the job sequencer pushes
the completion record.

Two jobs can be in flight, in chirp-table copies 0 and 1, taken in turn.
The copy travels with every tile, beat, block and output beat, and
``job_run[copy]`` (``hrs_job_run_t``) holds the fields each unit needs.
The job sequencer keeps a copy's descriptor fields and tile size constant
from the job's start, and its frame exponent and missing counts from the
end of its header pass, until its completion.

1.1 Modes in the units
----------------------

The modes of the interface datasheet (sections 2.7, 3.5 and 3.6) touch
the units as listed below. The cube fetch and the cube writer do not
depend on the mode, because the writer takes each region's beats in
address order with their ``region_last`` flags.

=====================  ==================================================================
module                 work of TDM and DDMA
=====================  ==================================================================
``hrs_frame_regs``     JOB_SLOTS0 and JOB_SLOTS1 staged and pushed with the job
``hrs_frame_job``      mode checks, slot-table check, M_s = M / T found without a
                       divide, ``slot_tx`` and ``slot_chirps`` in ``job_run``
``hrs_corner_turn``    slot order, chirp n T + t, zero fill past M_s, slot and vgroup
                       in the sideband
``hrs_tdm_rotate``     phase of each bin and slot, rotation, pass-through otherwise
``hrs_cell_buffer``    rows of V_FFT x N_D words written by vgroup, bin powers P[m],
                       DDMA band choice, N_c cells of V words, power of the written
                       words, BAND, power row of ceil(N_c / 8) beats
=====================  ==================================================================

Two rules follow from the modes. A row is framed by ``row_first`` and
``row_last`` of the sideband, never by the channel group, because a TDM
row has T x C / P blocks and its first block need not carry vgroup 0. The
bin powers P[m] of a finished DDMA row, and its BAND of every cell, are
kept with the row's half until the half is read, because the next row
starts to sum its own powers into the accumulator while the band choice of
the finished row still needs every P[m]. A half is complete when its band
choice and power row are done.

2 Boundaries
============

Signals follow the source_destination_meaning rule. Every valid/ready pair
transfers in a cycle where both are high. The boundaries are listed below.

2.1 Registers and job sequencer
-------------------------------

The signals between the registers and the job sequencer are listed below.

=========================  =====  ======================  =========================================
signal                     from   type                    meaning
=========================  =====  ======================  =========================================
regs_job_valid             regs   logic                   the job queue is not empty
regs_job_head              regs   hrs_job_t               the oldest job
job_regs_pop               job    logic                   the head leaves the queue (start, reject or
                                                          flush)
regs_job_flush             regs   logic                   the head job is removed by a FLUSH, held
                                                          while such jobs remain
job_regs_cpl_valid         job    logic                   push a completion record
job_regs_cpl               job    hrs_job_cpl_t           the record
job_regs_irq_done          job    logic                   a done job with IRQ set completes
job_regs_err_valid         job    logic                   error record (REJECT, MISSING)
job_regs_err               job    hrs_frame_err_rec_t     the record
job_regs_count             job    hrs_frame_count_evt_t   counter increments
job_regs_status            job    logic [1:0]             STATUS bits 1:0
job_regs_last_frame        job    logic [31:0]            LAST_FRAME
job_regs_last_valid        job    logic                   its valid bit
job_regs_range_active_s2   job    logic                   ``range_active`` after its synchronizer,
                                                          STATUS bit 3
job_regs_win_claim         job    logic [1:0]             window banks in use, set in the start cycle
=========================  =====  ======================  =========================================

The CPL_OVF record and CNT_CPL_LOST are made in the registers, which see
whether the completion queue takes the push.

2.2 Job sequencer and cube fetch
--------------------------------

The signals between the job sequencer and the cube fetch are listed below.
``job_run`` is also read by the corner turn, the cell buffer and the cube
writer.

=========================  =====  ===============================  ================================
signal                     from   type                             meaning
=========================  =====  ===============================  ================================
job_run                    job    hrs_job_run_t [2]                fields of each copy
job_fetch_hdr_valid        job    logic                            start the header pass of a copy
job_fetch_hdr_copy         job    logic                            its copy
fetch_job_hdr_ready        fetch  logic                            the fetch takes it
fetch_job_hdr_valid        fetch  logic                            one chirp header
fetch_job_hdr_chirp        fetch  logic [CHIRP_W-1:0]              chirp k
fetch_job_hdr_words        fetch  logic [15:0][31:0]               header words 0 to 15
fetch_job_hdr_error        fetch  logic                            the burst had an error response
fetch_job_hdr_done         fetch  logic                            the last header has been given
job_fetch_tile_valid       job    logic                            next tile of the job in flight
job_fetch_tile             job    hrs_tile_t                       the tile
fetch_job_tile_ready       fetch  logic                            the fetch takes it
fetch_job_lookup_valid     fetch  logic                            chirp-table read
fetch_job_lookup_copy      fetch  logic                            copy
fetch_job_lookup_chirp     fetch  logic [CHIRP_W-1:0]              chirp k
job_fetch_lookup_used      job    logic                            chirp k is used, next cycle
job_fetch_lookup_shift     job    logic signed [SHIFT_W-1:0]       s_k clamped to 33, next cycle
fetch_job_reads_done       fetch  logic                            one-cycle pulse, every read of
                                                                   the last tile of the newest job
                                                                   in flight is issued
fetch_job_read_error       fetch  logic                            a read burst had an error
fetch_job_read_error_copy  fetch  logic                            its copy
=========================  =====  ===============================  ================================

Header words are given whole, one chirp per pulse, in chirp order. The job
sequencer adds the header results in order and, after
``fetch_job_hdr_done``, fixes the frame exponent before it issues the first
tile.

2.3 Cube fetch and corner turn
------------------------------

The signals between the cube fetch and the corner turn are listed below.

=========================  =====  ======================  =========================================
signal                     from   type                    meaning
=========================  =====  ======================  =========================================
turn_fetch_half_free       turn   logic [1:0]             the half can be filled
fetch_turn_beat_valid      fetch  logic                   one read beat
fetch_turn_beat            fetch  hrs_tile_beat_t         its copy, place and shift
fetch_turn_beat_data       fetch  logic [255:0]           four range words, bin 4i + j in bits
                                                          64j + 63 to 64j, zeroed on error
fetch_turn_tile_valid      fetch  logic                   the half holds a complete tile, after
                                                          its last beat
fetch_turn_tile_half       fetch  logic                   which half
fetch_turn_tile            fetch  hrs_tile_t              the tile
=========================  =====  ======================  =========================================

Beats arrive at one per cycle at most and are never held, because
``m_axi_rready`` is high. A half is taken by the fetch from the cycle in
which it sends the first request of a tile into it until the corner turn
has read the whole tile and raises ``turn_fetch_half_free`` again.

2.4 Corner turn, Doppler FFT and cell buffer
--------------------------------------------

The Doppler path advances on ``cell_dop_en``, which the cell buffer drives
low when both row halves are full. The corner turn reads its window table
through the registers. ``hrs_tdm_rotate`` sits between the FFT and the cell
buffer on the same enable, with the same ports on both sides
(``fft_rotate_*`` in, ``rotate_cell_*`` out), and delays words and
sideband alike by a fixed number of advances in every mode. It rotates
only when the job's MODE is TDM and passes words unchanged otherwise.

=========================  =====  ==============================  ================================
signal                     from   type                            meaning
=========================  =====  ==============================  ================================
cell_dop_en                cell   logic                           one advance of the Doppler path
turn_regs_win_addr         turn   logic [9:0]                     {bank, index}
regs_turn_win_coef         regs   logic [17:0]                    entry, one cycle later
turn_fft_valid             turn   logic                           a sample moves in this advance
turn_fft_data              turn   [P-1:0][2*W_DIN-1:0]            lane l is channel gP + l, {q, i}
turn_fft_sb                turn   hrs_dop_sb_t                    block sideband
fft_rotate_valid           fft    logic                           a bin leaves
fft_rotate_data            fft    [P-1:0][2*W_DOUT-1:0]           natural order
fft_rotate_sb              fft    hrs_dop_sb_t                    block sideband
rotate_cell_valid          rot    logic                           a bin leaves, rotated in TDM mode
rotate_cell_data           rot    [P-1:0][2*W_DOUT-1:0]           natural order
rotate_cell_sb             rot    hrs_dop_sb_t                    block sideband
turn_job_lookup_copy       turn   logic                           chirp-table read for zero fill
turn_job_lookup_chirp      turn   logic [CHIRP_W-1:0]             chirp n
job_turn_lookup_used       job    logic                           chirp n is used, next cycle
=========================  =====  ==============================  ================================

The corner turn gives the blocks of one row in slot order t = 0 to T - 1
(t = 0 alone in plain and DDMA mode) and within a slot in group order
g = 0 to C / P - 1, then the next row. Its sideband carries the bin
exponent E_f - n_b, whether a read error zeroed data of the row's tile,
the slot t (0 in plain and DDMA mode), ``row_first`` on the block of
t = 0 and g = 0, ``row_last`` on the block of t = T - 1 (0 in plain and
DDMA mode) and g = C / P - 1, and ``vgroup``, the group of virtual
channels that the block's lanes fill: SLOT_TX[t] x C / P + g in TDM mode
and g otherwise, 7 bits wide. A row has V_FFT / P blocks. The FFT adds R_D
to the exponent. The rotation reads the job's MODE, T and LOG2ND from
``job_run`` by the sideband's copy.

2.5 Cell buffer and cube writer
-------------------------------

The signals between the cell buffer and the cube writer are listed below.

=========================  =====  ======================  =========================================
signal                     from   type                    meaning
=========================  =====  ======================  =========================================
cell_write_valid           cell   logic                   one output beat
cell_write_data            cell   logic [255:0]           the beat, as written to memory
cell_write_tag             cell   hrs_write_tag_t         kind, copy, row, last flags
write_cell_ready           write  logic                   the writer takes it
write_job_done             write  logic                   every response of a job is in
write_job_done_copy        write  logic                   its copy
write_job_error            write  logic                   a write burst had an error response
write_job_error_copy       write  logic                   its copy
=========================  =====  ======================  =========================================

Each row is given as its header beat, its cell beats in address order and
its power beats in address order, rows in ascending order. The cube writer
turns the stream into bursts at the addresses of the interface datasheet,
section 4, and raises ``write_job_done`` once the beat tagged ``job_last``
and every earlier beat has its response.

2.6 Error records
-----------------

``fetch_regs_err_valid`` with ``fetch_regs_err`` and
``write_regs_err_valid`` with ``write_regs_err`` (``hrs_frame_err_rec_t``)
carry the RRESP and BRESP records, and ``fetch_regs_rresp`` and
``write_regs_bresp`` the counter increments. The registers write records
that meet in one cycle in the order job, fetch, write.

3 Top
=====

``hrs_frame_top`` holds the units and no logic of its own. ``rst_n`` passes
through ``hrs_reset_sync``, whose output resets every unit, so the block
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.
The three ``range_*`` ports go to the job sequencer alone, which
synchronizes them (Harar-RSP Job Sequencer, section 2.4) and passes the
synchronized ``range_active`` to the registers for STATUS bit 3. ``irq``
comes from the registers.
The Doppler FFT is an instance of ``hrs_fft`` with the parameters below.
Its idle flag ``fft_empty`` is used by no unit.

============  ==========================  =========================================
parameter     value                       meaning
============  ==========================  =========================================
N_LANES       N_LANES of the top          samples per clock P
LOG2_NMAX     9                           largest N_D, 512
LOG2_NMIN     4                           smallest N_D, 16
W_IN          25                          input width, I and Q
W_OUT         32                          output width, so R_D = 2
INVERSE       0                           forward transform
FIXED         1                           fixed mode, no block exponent
SB_T          ``hrs_dop_sb_t``            block sideband
============  ==========================  =========================================

The TDM rotation is the instance ``u_tdm_rotate`` of ``hrs_tdm_rotate``,
placed between ``u_doppler_fft`` and ``u_cell`` on ``cell_dop_en``. The FFT
drives ``fft_rotate_*``, and ``rotate_cell_*`` feed the cell buffer's
Doppler input. Its parameters are listed below.

============  ==========================  =========================================
parameter     value                       meaning
============  ==========================  =========================================
N_LANES       N_LANES of the top          lanes P
LATENCY       30                          advances from the FFT output to the
                                          cell buffer input
============  ==========================  =========================================

The build parameters N_CHANNELS and N_LANES pass to every unit that takes
them. ``make lint`` and ``make elab`` check both builds, and
``make synth-frame`` synthesizes the large build at the slow corner with
the constraints of ``syn/hrs_frame_top.sdc``.
