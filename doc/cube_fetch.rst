.. ----------------------------------------------------------------------------
.. cube_fetch.rst : AXI4 read manager of the frame processor
.. ----------------------------------------------------------------------------

======================
Harar-RSP Cube Fetch
======================

:Release: 1.2

1 Design
========

``hrs_cube_fetch`` is the AXI4 read manager of the frame processor. It
reads the chirp headers of a job for the job sequencer, then the tiles that
the job sequencer issues, and passes every read beat to the corner turn
with a tag that gives its place in the tile buffer. Reads use ARID 0, so
data returns in request order, and the tag of every burst waits in an
ordered queue until its last beat. ``m_axi_rready`` is a flip-flop that is
cleared by reset and set on the first clock edge after it. Every AXI4
output is a flip-flop or a constant. The unit is built from the parts
below.

==================  ============================================================
part                job
==================  ============================================================
header walker       one 2-beat burst per chirp 0 to M - 1 of a header pass
chirp walker        chirp-table lookup of every chirp of a tile, used chirps
                    with their address into the chirp queue (four entries)
burst maker         for each queued chirp and each channel, the tile's bursts,
                    split at 4 KB
address skid        the AR channel, a two-entry ``hrs_skid`` loaded from the
                    header walker or the burst maker
tag queue           one entry per burst requested and not yet complete (64)
read path           beat numbering, error zeroing, header assembly, tile
                    completion, error records
==================  ============================================================

The parameter is N_CHANNELS (C), the build's channel count.

2 Operation
===========

2.1 Header pass
---------------

A header pass is taken with ``job_fetch_hdr_valid`` when no other header
pass is being requested. The walker then requests chirp k at
CUBE_BASE + k x CHIRP_STRIDE, bits 5 to 0 cleared, with ARLEN 1, for k = 0
to M - 1, one burst a cycle when the address channel and the tag queue
allow. A header is 64-byte aligned, so it never crosses 4 KB. The two
beats of a chirp are collected and handed over whole on
``fetch_job_hdr_valid``, one cycle after the last beat, with the chirp
number, the 16 words (word w in bits 32w + 31 to 32w of its beat) and
``fetch_job_hdr_error``. A beat with an error response gives zero words.
``fetch_job_hdr_done`` is a pulse in the cycle after the header of chirp
M - 1 is handed over.

2.2 Tiles
---------

A tile is taken with ``job_fetch_tile_valid`` when the chirp walker is idle
and the next tile half is free. The halves are filled in turn, starting
with half 0 after reset. A half is free when ``turn_fetch_half_free`` is
high for it and the fetch holds no claim on it. The claim is made when the
tile is taken. It is dropped once the tile has been handed over and
``turn_fetch_half_free`` has been seen low for that half, so the corner
turn must hold it low for at least one cycle after
``fetch_turn_tile_valid`` and before it rises again.

The chirp walker looks up every chirp 0 to M - 1 of the job, one a cycle,
through ``fetch_job_lookup_*``, and keeps the beat address of each chirp's
channel 0 at the tile's first bin as a running sum:

    A_k = (CUBE_BASE + k x CHIRP_STRIDE + 64 + 8 (OFFSET + row_first)) / 32

with CUBE_BASE and CHIRP_STRIDE taken with bits 5 to 0 cleared. A used
chirp is held back until the next used chirp or the end of the walk is
found, so the entry of the tile's last used chirp carries a last flag. A
lookup is made only while the chirp queue has room for its result.

The burst maker takes the head of the chirp queue and gives, for channel
c = 0 to C - 1, ceil(bins / 4) beats from A_k + c x CHANNEL_STRIDE / 32
(CHANNEL_STRIDE with bits 4 to 0 cleared), as one burst, or as two when
the beats cross a 4 KB boundary. A tile has at most 64 bins, so a burst
is at most 16 beats. The channel addresses are kept as a running sum too,
so the unit has no multiplier.

2.3 Address channel and throughput
----------------------------------

The AR channel leaves through a two-entry skid buffer (``hrs_skid``), whose
ready is a flop, so ``m_axi_arready`` loads only the buffer's registers. A
burst enters the buffer when its ready is high and the tag queue is not
full, and is offered on the port one cycle later. Its tag enters the queue
as the burst enters the buffer, so the queue counts every burst from then
to its last beat, one of them at most still held in the buffer, and at
most 64 are outstanding. The burst maker wins over the header walker,
which only runs once every read of the previous job has been issued.

One burst leaves each cycle while the subordinate takes them, the chirp
queue holds a chirp and the tag queue is not full. The short-burst job
(M = 512, R = 64, G = 4, one-beat bursts) needs one read beat every two
cycles at a read latency of 100 cycles, that is 50 bursts outstanding, which
the queue allows. A run of missing chirps stalls the burst maker for one
cycle per chirp.

2.4 Read path
-------------

Every R beat is numbered within its burst, and its tag is that of the head
of the tag queue, with the beat index in the tile (four bins a beat) set to
the burst's first beat plus the beat's number. The beat and its data are
given to the corner turn one cycle after the R beat, the data zeroed when
the response is not OKAY. The tag's error flag is set on a beat with an
error response and on every later beat of its burst. The head leaves the
queue with RLAST.

After the last beat of a tile, ``fetch_turn_tile_valid`` is raised for one
cycle with the half and the tile, one cycle after that beat is given. A
tile of a job whose chirps are all missing (``all_missing`` of its copy)
is not walked and has no bursts. It is handed over in the cycle after the
chirp queue and the tag queue are both empty, so tiles are handed over in
the order they were taken, and at once when the tiles before it are
complete.

``fetch_job_reads_done`` is a one-cycle pulse when the address channel
takes the last burst of a tile marked last, or when such a tile has no
bursts and is handed over.

2.5 Read errors
---------------

A burst with an error response on any beat is reported once, one cycle
after its last beat: ``fetch_regs_err_valid`` with an RRESP record (code 3,
the job's ID and the burst's byte address), ``fetch_regs_rresp`` for the
counter and the interrupt, and ``fetch_job_read_error`` with the burst's
copy. Header bursts and tile bursts are reported alike.

3 Interfaces
============

The ports other than the AXI4 read channels of the Frame Processor
Interface Datasheet and the boundaries of the Frame Processor Design are
listed below.

=========================  =====  ======================  =========================================
signal                     dir    type                    meaning
=========================  =====  ======================  =========================================
fetch_regs_err_valid       out    logic                   one RRESP record
fetch_regs_err             out    hrs_frame_err_rec_t     the record
fetch_regs_rresp           out    logic                   CNT_RRESP increment and RRESP interrupt
=========================  =====  ======================  =========================================

4 Storage and timing
====================

The storage of the unit is listed below. Every part is in flip-flops.

==================  ========  ========  =========================================
storage             entries   bits      contents
==================  ========  ========  =========================================
tag queue           64        55        kind, copy, half, chirp, channel, first
                                        beat, shift, last flags, beat address
chirp queue         4         45        chirp, shift, beat address, half, last
header words        1         256       the first beat of a header
address skid        2         36        beat address, ARLEN, last burst of the
                                        job's reads
==================  ========  ========  =========================================

The longest paths are the tile's first beat address (a 12-bit and a 27-bit
adder) and the burst maker (a queue read, the 4 KB room and the channel
address adder). Every output is driven from a flop or is a constant, except
``fetch_job_tile_ready``, ``fetch_job_hdr_ready`` and
``fetch_job_lookup_*``, which are logic of flops, and of
``turn_fetch_half_free`` for the first.

5 Verification
==============

The bound checker ``hrs_cube_fetch_checker`` asserts that ARLEN is at most
15, that no burst crosses 4 KB, that ARVALID and the burst stay stable
until ARREADY, that the tag queue counts every burst from its offer to its
last beat, and at most one more held in the address skid buffer, and holds
at most 64, that RREADY is high from the first clock
edge after reset, that RLAST comes on the counted last beat of every burst
and no beat comes without a burst, that beats and tiles go only to a half the
fetch holds, and that the header pass ends after its last header. The FIFO
checker of ``hrs_fifo`` covers the chirp and tag queues.

The unit tests run the unit against an AXI memory model with random read
latency and error responses on two address ranges, and against stand-ins of
the job sequencer and the corner turn. The turn's stand-in lowers a half's
free flag up to six cycles after the hand-over and holds the half for a
random time, long enough in some cases that the fetch must wait for it, and
fails a beat into a half from its hand-over until its release. A Python
reference of the Frame Processor Interface Datasheet, sections 2.1, 2.5 and
4.4, gives the address and length of every burst, the tag and data of every
beat, the header words and errors, the tile hand-overs, the error records
and the burst count at each ``fetch_job_reads_done``, and the testbench
compares all of them. Each run has six jobs on two copies: two jobs of up
to 32 chirps, one of 96 chirps and five or more tiles, one whose chirps are
all missing, the short-burst job (M = 512, G = 4, one-beat bursts) and one
of one or two chirps with seven or more tiles. The tests are
listed below.

=========================  =====  ===================================================
test                       build  memory
=========================  =====  ===================================================
axi_fetch_large            large  30% AR and R stalls, latency 1 to 60
axi_fetch_small            small  the same
axi_fetch_rate             large  no stalls, latency 40, at least 98% of the cycles
                                  of the short-burst job's tiles issue a burst
axi_fetch_outstanding      large  an R beat at most every two cycles, latency 100,
                                  the short-burst tiles keep at least 49% and
                                  exactly 64 bursts are outstanding at the peak
=========================  =====  ===================================================
