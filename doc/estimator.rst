.. ----------------------------------------------------------------------------
.. estimator.rst : polynomial estimator design and arithmetic
.. ----------------------------------------------------------------------------

================================
Harar-RSP Polynomial Estimator
================================

:Release: 1.2

1 Design
========

The estimator (``hrs_estimator``) fits a polynomial of order K (1 to 7) to
the residual phase r(n) of every chirp's reference and turns the applied fit
into the phase coefficients E of that chirp. The residuals come from the
reference extractor (Harar-RSP Reference Extractor) at up to one a clock.
Each residual is projected onto the host-loaded basis p_0 to p_7 as it
arrives, with eight multiply-accumulates and one square a clock, into one of
two accumulator buffers. When a chirp's reference is complete its buffer is
closed and the next chirp's reference fills the other buffer, from the same
cycle on if need be.

A sequencer then decides the chirps one at a time, in chirp order. For a
fitted chirp it reads the accumulators, forms the coefficients c_0 to c_7,
the residual energy and its RMS, compares the fit with the profile's
tracking filter, accepts or rejects it, numbers an accepted fit, updates the
profile and computes E with one shared multiplier. The fit status and E go
to the chirp-buffer entry of the chirp through the buffer's estimator port.

Only a chirp with a chirp-buffer entry and a basis reaches the sequencer,
and it is fitted only when its close flags are clean and it found an
accumulator buffer free at its open. Any other chirp of that kind is
rejected without a fit (2.5), with its FIT_REJECT record, in its turn. A
chirp whose basis bank is not loaded is not fitted and takes its
profile's seed coefficients, and a chirp dropped at open is not decided at
all. Neither of these passes the sequencer, so they can follow each other
at one a clock. Every queue of the estimator has room by construction for
any sequence of chirp pulses and beats (3.1), and the estimator never waits
for the back end.

The units of the estimator are listed below.

=====================  ======================================================
module                 job
=====================  ======================================================
hrs_estimator          chirp queues, triage, buffer allocation, settings and
                       seeds by entry, basis banks in use, error records
hrs_est_tables         basis and matrix RAMs, host port, write stage, row
                       staging
hrs_est_project        basis read, products, double-buffered accumulators
hrs_est_decide         decision queue, coefficients, residual and RMS, gate,
                       decision, fit identity, profile state, chirps without
                       a basis
hrs_est_coef           PHASE_SCALE and matrix products, E
hrs_est_mult           three-stage signed multiplier of the projection
hrs_est_mult_wide      32 x 32 signed multiplier in five stages, or squarer
                       in three
=====================  ======================================================

1.1 Ports
---------

The ports of ``hrs_estimator`` are listed below. The parameter LOG2_NMAX is
that of the build. The parameter CLOSE_TO_DONE (33) is the largest number of
cycles from ``timing_est_close`` to the chirp's ``ref_est_done`` and sizes
the chirp queues (3.1).

=======================  =====  =========  ===================================
port                     dir    width      description
=======================  =====  =========  ===================================
clk                      in     1          clock
rst_n                    in     1          asynchronous reset, active low
timing_est_open          in     1          chirp opened, one cycle
timing_est_open_dropped  in     1          the chirp has no chirp-buffer entry
timing_est_open_entry    in     2          chirp-buffer entry of the chirp
timing_est_open_rec      in     record     chirp record (hrs_chirp_rec_t)
timing_est_open_profile  in     record     profile at open (hrs_profile_t)
timing_est_open_seed     in     9 x 48     profile's seed E at open
timing_est_close         in     1          chirp closed, one cycle
timing_est_close_flags   in     record     flags at close (hrs_chirp_flags_t)
ref_est_valid            in     1          residual valid
ref_est_index            in     11         sample index n
ref_est_residual         in     32         r(n), signed, 2^-24 turns
ref_est_implausible      in     1          not used, see 2.2
ref_est_done             in     1          reference complete, one cycle
ref_est_jumps            in     16         implausible samples of the chirp
ref_est_early_valid      in     1          ``ref_est_valid`` of the next cycle
ref_est_early_index      in     11         ``ref_est_index`` of the next cycle
ref_est_early_done       in     1          ``ref_est_done`` of the next cycle
regs_est_profile_reset   in     4          profile fit resets, one cycle
regs_est_basis_loaded    in     2          LOADED bit of each basis bank
regs_basis_en            in     1          host table access
regs_basis_we            in     1          host write
regs_basis_matrix        in     1          matrix (1) or basis (0) table
regs_basis_bank          in     1          table bank
regs_basis_addr          in     L+3        word index, L = LOG2_NMAX
regs_basis_wdata         in     18         write value
est_regs_basis_rdata     out    18         read value, one cycle after
est_regs_basis_busy      out    2          basis banks in use here
est_regs_err_valid       out    1          error record valid
est_regs_err             out    record     error record (hrs_err_rec_t)
regs_est_err_ready       in     1          record taken
est_regs_err_lost        out    1          error record lost, one cycle
est_regs_fit_accept      out    1          accepted fit, one cycle
est_regs_fit_reject      out    1          rejected fit, one cycle
est_regs_irq_stale       out    1          a profile became stale, one cycle
est_cbuf_fit_valid       out    1          fit of a chirp with an entry
est_cbuf_fit_entry       out    2          its chirp-buffer entry
est_cbuf_fit             out    record     fit status (hrs_fit_status_t)
est_cbuf_coef            out    9 x 48     coefficients E
=======================  =====  =========  ===================================

1.2 Chirp events
----------------

Chirp timing gives the estimator every chirp, dropped ones included, on the
outputs listed below. They are additions to ``hrs_chirp_timing`` and change
nothing else in it.

=========================  ===================================================
output                     value
=========================  ===================================================
timing_est_open            one cycle after the open, when the chirp's active
                           registers have settled (as ``timing_cbuf_open``,
                           but also for a dropped chirp)
timing_est_open_dropped    the chirp was dropped at open
timing_est_open_entry      its chirp-buffer entry
timing_est_open_rec        its record
timing_est_open_profile    its profile's active registers
timing_est_open_seed       its profile's active seed coefficients
timing_est_close           one cycle after the close, for every chirp
timing_est_close_flags     the chirp's final flags
=========================  ===================================================

The extractor must see the same chirps: ``ref_in_open`` and ``ref_in_close``
are the open and close delayed with the reference beats, so every chirp
gives exactly one ``ref_est_done``. In ``hrs_top`` it follows
``timing_est_close`` by exactly 33 cycles (5 cycles of delay ahead of the
extractor and 28 in it). The estimator queues the open record and close
flags of every chirp and pairs them in order with the reference-complete
events (3.1). The head of those queues is taken in the cycle of
``ref_est_done``, which is the triage of the chirp (3.1).

A residual in the cycle of ``ref_est_done`` belongs to the closing chirp,
unless its index is 0, in which case it is the next chirp's first sample.
Chirp timing never stores a closing chirp's beat in its close cycle, so the
rule only matters for a chirp whose reference starts in that cycle.

2 Arithmetic
============

The operators rnd, sat and ``>>>`` are those of the Harar-RSP Numeric
Format, section on conventions. sat is symmetric. All values are
two's-complement integers and the model must produce the same bits.

2.1 Formats
-----------

The formats are listed below. "Per basis unit" means a coefficient of a
basis vector of unit norm.

================  =======  ===================================================
value             bits     unit or binary point
================  =======  ===================================================
p_k(n)            18 s     basis value, 1.0 = 2^17, abs(p) <= 2^17 - 1
r(n)              32 s     2^-24 turns
v(n)              24 s     rnd(r, 8) saturated, 2^-16 turns
A_k               64 s     sum of r(n) p_k(n), 2^-41 turns per basis unit
A_E               64 u     sum of v(n)^2, 2^-32 turns^2
c_k               32 s     2^-16 turns per basis unit
residual          32 u     2^-32 turns^2
x_k               48 s     tracking filter, 2^-32 turns per basis unit
g_k               32 s     last good coefficient, as c_k
distance          32 u     2^-16 turns per basis unit
PHASE_SCALE       32 s     1.0 = 2^16
s_k               32 s     scaled coefficient, 2^-16 turns per basis unit
M_jk              18 s     matrix entry, binary point SH_j
SH_j              6 s      row shift, -32 to 31
E_j               48 s     binary point F_j of the phase synthesizer
================  =======  ===================================================

A_k has no overflow: abs(r) <= 2^31, abs(p) < 2^17 and S <= 2,048 bound it by
2^59, and A_E by 2,048 x 2^46 = 2^57. Each accumulator is kept as a 32-bit
low half with its carry and a 32-bit high half that adds the carry one
sample later, so no add is wider than 33 bits. A read adds the pending carry.

2.2 Projection
--------------

For every residual of a chirp, with v = sat(rnd(r, 8), 24)::

    A_k = A_k + r * p_k(n)      k = 0..7, p from the chirp's basis bank
    A_E = A_E + v * v

The accumulators of a buffer start at zero. Implausible samples enter the
sums with the residual that the extractor gave them (the coasted
prediction), and the jump limit rejects a chirp with too many of them. Only
a projected chirp (3.2) reads basis words and accumulates. A chirp without
a basis, a dropped chirp and a chirp that found no free buffer read no basis
word and take no buffer.

2.3 Coefficients and residual
-----------------------------

At the decision, for k = 0..7 and K the chirp's order::

    c_k      = sat(rnd(A_k, 25), 32)
    Q        = c_0^2 + c_1^2 + ... + c_K^2
    residual = A_E - Q, clamped to 0 .. 2^32 - 1

c_0 is used for the residual only.

2.4 Gate distance
-----------------

The distance of the fit from the tracking filter is the largest
difference, in c units, over k = 1..K::

    d_k      = c_k * 2^16 - x_k                       (49 bits)
    m_k      = d_k if d_k >= 0, else -d_k - 1
    distance = max(m_1 .. m_K) >>> 16

The gate is active when the profile has an accepted fit and is not stale.

2.5 Decision
------------

The rejection causes are the bits of ``hrs_reject_e``, set as listed below.
Flags are the chirp's flags at close.

============  ===  ==========================================================
cause         bit  set when
============  ===  ==========================================================
SHORT         0    SHORT of stream 0
LONG          1    LONG of stream 0
CLIP          2    REF_CLIP
JUMPS         3    implausible samples > jump limit
RESIDUAL      4    residual > residual limit
GATE          5    the gate is active and distance > gate limit
MISALIGNED    6    MISALIGNED
NO_BASIS      7    the chirp's basis bank was not loaded at its open
                   (no other bit is then set)
BUSY          8    the chirp found both accumulator buffers taken at its
                   open (3.2)
============  ===  ==========================================================

The causes are nine bits wide. The implausible count is the one given with
``ref_est_done``.

The fit is accepted when no cause is set. With h the profile's hold count,
H the hold limit, F whether the profile has an accepted fit and T whether it
is stale, all after the tag check of 2.6::

    accepted:  h = 0,                    decision ACCEPTED
    rejected:  h = min(h + 1, 65535)
               T' = F and (T or h >= H)
               decision SEED if not F, else STALE if T', else HELD

A profile becomes stale when T' is set and T was not. That raises
``est_regs_irq_stale`` and logs STALE. Every rejection pulses
``est_regs_fit_reject`` and logs FIT_REJECT, and every acceptance pulses
``est_regs_fit_accept``. The status sent is the decision, the fit identity,
the causes, the residual, its RMS, the new h and the implausible count.

A chirp with a chirp-buffer entry and a basis that was not fitted, because
a close flag set a cause or it found no free buffer, is rejected without a
fit. Only the close flags of the table above are causes (SHORT and LONG of
stream 0, REF_CLIP and MISALIGNED), and a chirp with none of them set has
clean close flags. Its causes are those of its close flags, JUMPS, and BUSY when it had no
buffer. RESIDUAL and GATE are not evaluated, and its residual and RMS are
zero. It is otherwise decided as above, in its turn in chirp order, so the
profile state, the fit identity and the records follow it exactly as they
would follow a fitted chirp that was rejected.

A bank counts as written from the first host write of any word of its basis
or matrix table that the register file carries out, and reset clears the
mark. The mark of the chirp's bank is taken in the cycle of
``timing_est_open``, so a write carried out in that cycle counts only for
later chirps. A chirp whose bank was not written at its open is not fitted.
Its decision is SEED with the causes 0x080 (NO_BASIS alone), and its fit
identity, residual, RMS, hold count and implausible count are zero. Its E
are the profile's seed coefficients. It leaves the profile state of 2.6, a
pending host reset included, and the fit identity as they were. It pulses
neither ``est_regs_fit_reject`` nor ``est_regs_fit_accept`` nor
``est_regs_irq_stale`` and logs nothing.

A chirp dropped at open is not decided. It has no header and no E, and
chirp timing logs and counts it (DROPPED), so the estimator neither fits nor
logs it. When its bank is written it counts as one held chirp of its
profile, whatever its S, K or bank. Each profile counts such chirps, to at
most 65535, and the next chirp of the profile that enters the decision
queue takes the count and clears it. Its decision starts from h plus that
count, after the clear of 2.6, so a run of dropped chirps moves the profile
towards STALE as held chirps would. A dropped chirp otherwise leaves the
profile state, the fit identity and the counters as they were and pulses
nothing. Because no dropped chirp needs the sequencer or a record, a run of
dropped chirps at one a clock cannot delay the decisions of the chirps that
are written. A chirp without a basis, dropped or not, leaves the count
alone.

2.6 Profile state
-----------------

Each profile keeps F, T, h, a tag (S, K, basis bank), x_1..x_7 and
g_1..g_7, all zero after reset. Before a decision the profile is cleared
(F, T and h to zero) when the chirp's S, K or basis bank differs from the
tag or when the chirp took a host reset of the profile. The tag then takes
the chirp's values. A host reset is held until the next chirp of its profile
with a chirp-buffer entry and a basis opens, which takes it in the cycle of
its ``timing_est_open``. A reset in that cycle counts for later chirps. The
reset therefore acts in chirp order, from the first such chirp that opens
after it, whatever the timing of the decisions.

After the decision, F = F or accepted, T = T' and the new h are stored. An
accepted fit also updates, for k = 1..K::

    x_k = c_k * 2^16                                  if the gate was not active
    x_k = x_k + (d_k >>> track_shift), modulo 2^48    otherwise
    g_k = c_k

A rejected fit leaves x, g and the profile's fit identity unchanged.

2.7 Fit identity
----------------

The estimator counts accepted fits over all profiles in a 16-bit register
I, zero after reset. An accepted decision sets I to I + 1, or to 1 when I is
65535, stores the new I as the profile's fit identity and reports it. HELD
and STALE report the profile's stored identity, which names the fit whose g
the chirp applies, and SEED reports 0. The sequencer reads the identity and
g of a held chirp in the same decision, and no other decision runs between
them, so a chirp never applies coefficients of two different fits.

2.8 Residual RMS
----------------

The residual RMS, in 2^-16 turns, is::

    rms = floor(sqrt(floor(residual / S)))

with the 32-bit residual of 2.3 and the chirp's S. It is 16 bits and does
not take part in the decision. The sequencer computes it with a restoring
divider that gives one quotient bit a cycle (32 cycles) and then a
restoring square root that gives one root bit a cycle (16 cycles).

2.9 Phase coefficients E
------------------------

A chirp decided SEED takes its profile's seed coefficients as captured at
open. Every other chirp with a chirp-buffer entry applies a_k = g_k (the
accepted fit itself, or the last good one), for k = 1..K::

    s_k = sat(rnd(a_k * PHASE_SCALE, 16), 32)
    t_j = M_j1 s_1 + ... + M_jK s_K                  j = 0..K+1
    E_j = sat(rnd(t_j, SH_j), 48)                     j = 0..K+1
    E_j = 0                                           j = K+2..8

M and SH_j are those of the chirp's basis bank. A negative SH_j is a left
shift. The host computes M so that E holds the forward differences of the
phase error e(n) scaled as the phase synthesizer expects (Harar-RSP Numeric
Format, phase synthesizer). With e(n) = PHASE_SCALE x the sum of r(m) over
m < n, entry M_jk is 2^(F_j - 16) N^j times the j-th forward difference at
n = 0 of the running sum of p_k, times 2^SH_j and rounded. The matrix is
never inverted on chip.

3 Timing
========

Every chirp passes triage in the cycle of its ``ref_est_done`` (cycle D),
when the head of the chirp queues is taken. In ``hrs_top`` D is 33 cycles
after ``timing_est_close``. Triage sorts the chirp into one of the decision
kinds listed below.

====================  ======================================================
kind                  chirps
====================  ======================================================
fitted                entry, basis, clean close flags, projected (3.2)
rejected without fit  entry, basis, and a close cause or no buffer
without a basis       bank not written at open, entry or not
dropped               no chirp-buffer entry, bank written
====================  ======================================================

Fitted chirps and chirps rejected without a fit enter the decision queue
in cycle D and are taken by the sequencer in chirp order, one at a time. The
sequencer takes the head in cycle s, the later of D + 1 and the cycle in
which it becomes free. The cycles of a decision are counted from s as listed
below, with r = max(s, D + 6), the first cycle in which the chirp's buffer
is closed, and j the cycle of the judgement, in which the profile state,
the hold count and the fit identity are written.

==========================  =================================================
step                        cycle
==========================  =================================================
buffer released (fitted)    r + 10
judgement j, fitted         r + 65
judgement j, without fit    s + 1
E started, c                j + 1, or j + 1 + K when accepted
fit output, SEED            c + 1
fit output, other           c + 16 + K + (K+2)(K+1)
FIT_REJECT record           the cycle of the fit output
STALE record                one cycle after the fit output
sequencer free              one cycle after the last record or output
==========================  =================================================

For K = 7 and a sequencer that is free at D + 1, a fitted chirp's fit
follows D by 174 cycles when accepted, 167 when held or stale and 73 when
SEED, and a chirp rejected without a fit by 98 cycles when held or stale
and 4 when SEED. A decision keeps the sequencer for at most 174 cycles at
K = 7, from s to the next s. A chirp without a basis is decided in cycle D,
and its fit waits in a queue of four for a cycle in which the sequencer
sends nothing, so it leaves in cycle D + 1 at the earliest. A dropped chirp
leaves the queues in cycle D.

The other latencies are listed below. The decision time is checked by an
assertion in ``hrs_estimator_checker``.

==========================================  ==================================
path                                        cycles
==========================================  ==================================
residual to its accumulation                6
reference complete to buffer closed         6
decision, closed buffer to fit output       at most 82 + 2K + (K+2)(K+1),
                                            168 for K = 7
==========================================  ==================================

The datasheet bounds the decision at 220 cycles for K = 7 (Harar-RSP
Interface Datasheet, section 4.2), and ``hrs_estimator_checker`` asserts
that bound on every decision.

A chirp waits in the decision queue only behind chirps that hold a
chirp-buffer entry and are still undecided, so at most three decisions run
before it after its reference completes. Its fit therefore follows D by at
most 1 + 4 x 174 - 1 = 696 cycles at K = 7. Chirps that close at least 174
cycles apart never wait, because each decision then ends before the next
reference completes, and they are never BUSY (3.2).

The basis banks in use (``est_regs_basis_busy``) count the chirps of each
bank from ``timing_est_open`` to their decision, which is cycle D for a
dropped chirp or one without a basis and the fit output for the
others. The register file refuses host table accesses to a bank in use here
or in the chirp buffer, so the estimator and the host never meet on a table
port.

3.1 Chirp queues
----------------

The queues of the estimator are listed below. The first three only follow
the extractor's pipeline and give up their head in cycle D, whatever the
sequencer does. The others hold chirps with a chirp-buffer entry, so they
are bounded by the chirp buffer's four entries.

======================  =======  =============================================
queue                   depth    contents
======================  =======  =============================================
chirp order             36       basis written, dropped, entry, basis bank,
                                 projected
close flags             36       SHORT[0], LONG[0], REF_CLIP, MISALIGNED
basis bank              36       bank and projected mark of the chirps whose
                                 reference is still arriving
fit settings            4        frame, chirp, profile, S, K and the
                                 profile's limits, by chirp-buffer entry
seed coefficients       4        one set for each chirp-buffer entry
decision queue          4        entry, close causes, implausible count,
                                 projected mark and buffer
unfitted fits           4        entries of chirps without a basis waiting
                                 for the output port
error records           4        FIT_REJECT and STALE records
======================  =======  =============================================

The depth of 36 is CLOSE_TO_DONE + 3, and it holds chirps at the highest
rate the inputs allow, a chirp pulse every cycle. A chirp closes at least
one cycle after it opens and only one chirp is open at a time, so at most
one chirp closes in a cycle. When a chirp opens in cycle t, the chirp before
it closes in the same cycle, and the chirps still queued are those that
closed in cycles t - 33 to t, with the new one 35 at most. The oldest of them
can leave in cycle t, but the FIFO does not count a slot freed in the cycle
of a push, so the queue needs one entry more. The close flags and basis bank
queues hold fewer. The checker asserts that a reference completes at most
CLOSE_TO_DONE cycles after its close and that no queue overflows.

A chirp enters the decision queue or the unfitted queue only with a
chirp-buffer entry, and it keeps that entry until its fit is sent. The chirp
buffer opens an entry again only after the fit of its last chirp has
arrived, which the checker asserts, so the decision queue, the unfitted
queue and the sequencer together hold at most four chirps, each with an
entry of its own. The fit settings and seeds are kept by entry for the same
reason.

An error record waits in its queue until the register file takes it, which
it does only in a cycle without a record of chirp timing or the output DMA.
A record that finds the queue full is kept when the register file takes the
oldest record in the same cycle, as in every other record queue of the
block. Otherwise it is lost, and ``est_regs_err_lost`` sets ERR_STATUS bit 8
and LOG_OVF in the same way as a record lost in chirp timing's queue. The sequencer makes at most two records a decision, so no
record is lost while the register file takes one in every few cycles.

The busy count of each basis bank can reach the order queue's depth plus
the four chirps with an entry, so it is 6 bits wide.

3.2 Accumulator buffers
-----------------------

A chirp is projected when, in the cycle of its ``timing_est_open``, it has a
chirp-buffer entry, its bank is written and fewer than two projected chirps
hold a buffer. A projected chirp holds a buffer from the cycle after its
``timing_est_open`` until it releases it. A chirp that passes triage as
fitted releases it in cycle r + 10 of its decision (3). A projected chirp
with a close cause has its buffer cleared instead of closed and releases it
in cycle D. A release in the cycle of an open is not yet counted for that
open. A chirp that has an entry and a written bank but finds two buffers
held is not projected and is rejected at its decision with BUSY.

The projection fills the buffers alternately. The fill pointer moves to the
other buffer in cycle D of a chirp that passes triage as fitted, and stays
in cycle D of a projected chirp with a close cause, whose buffer is filled
again by the next projected chirp. The next chirp's first residual arrives
in cycle D at the earliest (sample 0 in the cycle of ``ref_est_done``) and
already follows the moved pointer. The close and the clear reach the
accumulators in cycle D + 5, the stage at which that residual is added, and
a clear keeps only such a first residual of the next chirp. With at most two
buffers held, the buffer that a projected chirp fills is always free when
its reference starts. The checker flags a reference that enters a buffer
still waiting for its decision.

The register file refuses a host write to a basis or matrix bank while a
chirp that names it is in the estimator, from its ``timing_est_open`` to its
decision (3), so a queued chirp is always decided with the tables as they
were at its open.

3.3 Host port
-------------

The register file carries out one host table access at a time on the
``regs_basis_*`` port. A read is carried out in the cycle of the access, and
its value is held on ``est_regs_basis_rdata`` from the next cycle until the
next read, so the register file reads it at the end of its wait state. A
write passes a register stage and reaches the RAMs and the row staging one
cycle after the access. The register file decides a write late in the cycle
from the APB address, and only the stage's valid flag takes that decision,
so the address no longer reaches the matrix flops or the RAM enables in one
cycle.

A read in the cycle after a write of the same word would find the RAM not
yet written, so it takes the value from the write stage. For a basis word
that is the written row 7 or the staged row. The register file separates
two accesses by at least the setup phase of the second and never reads in
that cycle, but the unit testbench drives the port directly and does. The
basis RAM has one port, which a commit takes in its cycle, so a host read
of another sample of the same bank in that cycle cannot be served. The
checker asserts that it never occurs.

The basis RAM of each bank takes its enable, write enable and address from
registers. The projection's read of a cycle is formed one cycle ahead from
the extractor's ``ref_est_early_*`` ports, which carry the valid, index and
done of the next cycle, and from the two head entries of the basis bank
queue as they will be in that cycle. The commit of a staged sample is
known one cycle ahead from the host write that the stage takes. Both are
registered, with the projection read winning as before, and only the host
read, whose address is a register of the register file, is added after
those registers. The RAMs therefore see the same accesses in the same
cycles as when the read was formed in its own cycle, and the
``ref_est_early_*`` ports must equal the ``ref_est_*`` ports of the next
cycle, which the extractor's output registers give (Harar-RSP Reference
Extractor, section 1.1) and the checker asserts.

A read of either table of a bank not written since reset returns zero. The
tables keep a mark of each bank's first write for these reads alone, and
the mark does not decide whether a chirp is fitted. The RAMs keep their
contents through a reset, and a bank shows them again from its first write
after the reset.

The host port timing is listed below.

==========================================  ==================================
path                                        cycles
==========================================  ==================================
host read to ``est_regs_basis_rdata``       1, held until the next read
host write to the RAM or row staging        1
host write to the bank's read mark          1
==========================================  ==================================

3.4 Synthesis
-------------

The products of the decision and of E are pipelined so that no stage of
them holds more than a 16 x 17 partial product or an add of about 34 bits.
The decision squarer forms three half-word products of c_k and adds them in
two more stages. The coefficient unit registers its operands and multiplies
in four stages, with the four half-word products summed in the second. The
sum of squares and each row sum of E are kept in two halves whose carry
joins one cycle later, and the accumulator release leaves a flop. The unit
tests of section 5 match the model bit for bit after the change. The
coefficient unit's drain grew from 6 to 10 cycles, which is the growth of
the decision time above. The sum of squares is whole one cycle before the
residual reads it, so the squarer's extra stage costs no cycle.

Three more paths were cut when the chirp queues were added, without a
change of the decision time. The rounding bias of E is decoded with a row's
last product and added in two halves. The tracking filter value is selected
one stage ahead of the gate subtraction. The residual A_E - Q is taken in two
halves in the last two drain cycles. The basis word also leaves a flop
before the projection multipliers, which adds one cycle from a residual to
its accumulation and from a reference's end to its buffer's close.

Three more paths were cut after the whole top missed the ideal clock on
them. The host write stage of 3.3 keeps the APB address decode off the
matrix flops and the basis RAM enables. The projection multiplier forms four
quarter products (17 x 10 bits for the basis, 17 x 13 for the energy
square), adds them in pairs and then joins the halves. That is one stage
more than before, so a residual reaches its accumulator and a closed
reference its buffer one cycle later. The gate difference is stored from its
register, and the tracking filter's next value is shifted and added in two
stages behind it, so the profile update only selects it. The decision time
did not change.

The small build (LOG2_NMAX = 10) later missed the ideal clock by 894 ps
on the basis RAM pins, from the extractor's ``ref_out_done`` through the
projection's bank select and the RAM's write enable, which synthesis also
used as the select of the address, to the address of every macro of a
bank. Both nets, of 36 macro pins each in the small build, were driven by
single cells of the smallest size, which the report times as they stand,
while the large build's nets of 72 and more pins count as buffered there.
The basis RAM controls therefore leave registers (3.3), so that no net of
RAM pins follows another in a cycle, with no change of any cycle at the
ports (Harar-RSP Synthesis and Timing Sheet, section 9).

The whole top then missed the ideal clock by 57 ps on ten estimator ends:
the coefficient unit's 17 x 16 middle product, the gate difference and the
tracking filter's add. Each got one more register stage. The multiplier of
the coefficient unit forms every half-word product from two byte products of
the second operand and joins them a stage later, so a product takes five
stages and E two cycles more (the gap before the matrix products and the
drain each grew by one). The gate difference is taken in two halves of 24
and 25 bits with the borrow a cycle later, its magnitude is registered before
the running maximum, and the tracking filter's next value is added in two
halves. The distance is whole two cycles before the residual reads it and the
filter's next value long before the profile update, so only E adds cycles to
the decision, which grew from 166 to 168 cycles at K = 7. The unit tests of
section 5 match the model bit for bit after the change. With these stages,
the queues of section 3.1 and the dropped-chirp counts of 2.5, ``make synth``
gave +70 ps by the estimate and +23.9 ps by the ideal clock, with no failing
end. The estimator's worst end by the ideal clock was +88 ps, from the
coefficient unit's row shift to E.

The figures of ``make synth-unit UNIT=hrs_estimator PARAMS="LOG2_NMAX=11"``
(large build, slow corner, 3.125 ns clock) are listed below. The first
column is from the document's earlier revision. The second was measured
again on the design as it stood before the chirp queues were changed, the
third includes the chirp queues and was measured again with the same result,
and the fourth includes the changes above.

======================  ===========  ===========  ===========  ===========
figure                  pipelined    same design  chirp        host write
                        products     rerun        queues       stage
======================  ===========  ===========  ===========  ===========
slack, estimate         +105 ps      +72 ps       +13 ps       +44 ps
slack, ideal clock      +6 ps        -104 ps      +67 ps       +28 ps
ends failing, ideal     0            8            0            0
cells                   62,955       62,795       64,162       66,341
registers               14,436       14,436       14,789       15,942
area                    34,928 um2   34,927 um2   35,102 um2   35,673 um2
======================  ===========  ===========  ===========  ===========

The worst path by the estimate now runs from the sequencer's buffer select
to the projection accumulators, and the worst by the ideal clock from the
coefficient unit's shift to its output. The unit on its own does not show
the APB path, because its ports carry a budget of a quarter period and not
the register file's decode. In the whole top (``make synth``) the
estimator's worst ends by the ideal clock are +13 ps on the gate
subtraction, +119 ps on the projection products and +301 ps from
``apb_paddr`` to the basis RAM enables.

4 Registers
===========

The estimator's registers (CTRL.RESET_FIT, BASIS_ADDR, BASIS_DATA,
PROF_FIT0 to PROF_FIT3, PROF_SCALE, CNT_FIT_REJECT and CNT_FIT_ACCEPT) and
the layout of the basis and matrix tables are given in the register map of
the datasheet (Harar-RSP Interface Datasheet, sections 6.2, 6.3 and 6.7).

5 Verification
==============

The testbench ``dv/unit/est/tb_est.sv`` drives the estimator from a
cycle-by-cycle stimulus file and compares every fit status (fit identity and
residual RMS included), every E, every error record and the counts of
rejections, acceptances, stale events and fits bit for bit with the model
``dv/unit/est/est_ref.py``, which was written from this document. Fits are
matched in chirp order within each chirp-buffer entry, because the fit of a
chirp without a basis can pass that of an earlier chirp in the sequencer.
References complete at most 33 cycles after the close, as in ``hrs_top``. The host
tables are loaded through the host port with bases from a NumPy QR of the
powers of n over S samples, quantized, and some words are read back. A
read is compared in the cycle after it, in which the register file samples
it. The record port is stalled at random. A refused host write is driven as the
register file presents it, with the write strobe and no enable, and a block
reset holds ``rst_n`` low for one cycle. The testbench stands in for the
register file's LOADED bits. It sets a bank's bit in the cycle after the
first host write to the bank and clears both bits at a block reset, so a
case loads a bank and marks it loaded with the same writes. The tests are
declared in
``dv/unit/est/est.mk`` and listed below. Each generator also checks the
scenario's expected decisions, so a model change that loses a case fails
the pre-step.

=====================  ======================================================
test                   stimulus
=====================  ======================================================
est_orders             orders 1 to 7, peaks of 2 and 1.5 rad, S of 1,024 and
                       2,048 in the two banks; the model's c must lie within
                       2e-4 of the injected coefficients (relative to their
                       norm)
est_causes             SHORT, LONG, CLIP, MISALIGNED, JUMPS above and at the
                       limit, GATE and RESIDUAL (a phase step), each between
                       accepted fits
est_stale              hold count to the limit of 3, STALE and its interrupt,
                       reseed after stale past a failing gate
est_tag                change of K, of S and bank, the reset bit of the
                       profile and of another profile
est_corrupt            four saturated, clipped chirps and one with phase
                       jumps, then a clean fit within the gate of the first
est_dropped            dropped chirps that would accept and reject between fits
                       of one profile, which leave its state and the counts
                       alone
est_back_to_back       six chirps whose references follow each other with
                       no idle cycle, sample 0 in the end cycle
est_fit_id_wrap        fit identity from 65533 across the wrap to 1 on two
                       profiles, with held chirps naming each profile's own
                       last fit
est_no_basis           chirps on banks never written (dropped ones and
                       would-be rejects included), after refused writes and
                       a host read of zero, between fits on the other bank,
                       and across a host profile reset and a block reset. One
                       matrix word then marks bank 0 only, and six
                       back-to-back chirps alternate a marked and an
                       unmarked bank.
est_fast_unfitted      200 chirps without a basis one a cycle from reset,
                       then six order 7 fits (S = 8) closing 174 cycles
                       apart with one chirp without a basis in every other
                       cycle between them, two STALE decisions and a
                       dropped fit, then 100 more chirps one a cycle
est_table_reads        reads of both tables of both banks before any write,
                       reads in the cycle after a write of the same word
                       (matrix word, staged basis row, row 7) and of
                       another word, fits on the tables written back, and
                       reads after a block reset before and after the
                       bank's next write
=====================  ======================================================

The three tests below drive chirps with a basis at every spacing. Their
chirp-buffer entries are given as the chirp buffer would, only when the
model's fit of the entry's last chirp has left, and a chirp that finds none
is dropped.

=====================  ======================================================
test                   stimulus
=====================  ======================================================
est_spacing            order 7 chirps (S = 8) on four profiles closing one a
                       cycle (one beat each, SHORT), then 10, 100 and 171
                       cycles apart with some REF_CLIP; BUSY must occur at 10
                       and never at 171
est_condemned          SHORT, LONG, CLIP, MISALIGNED, JUMPS and SHORT with
                       CLIP, each between accepted fits 400 cycles apart,
                       then 40 of them mixed with clean chirps of 64 beats
                       back to back on two profiles, some dropped
est_beat_clock         300 order 7 chirps of S = 8 with a beat every clock
                       and no gap on two profiles, then eight chirps 200
                       cycles apart, of which the last four must be accepted
=====================  ======================================================

In ``est_record_pop`` eight rejected chirps make eight FIT_REJECT records
while the record port is held. The testbench opens the port only in a cycle
in which a record meets a full queue, so the fifth to eighth records are
pushed in the cycle of a pop. Every record must arrive in order, none may be
reported lost, and at least one such meeting must occur.

The identity counter of ``est_fit_id_wrap`` starts at 65533. The testbench
forces the counter to that value for one cycle after reset and releases it,
because reaching the wrap from zero would take 65,533 decisions.

The register window is tested in ``ctrl_regs`` and ``ctrl_regs_small``
(auto-increment, wrap, wait state, refusal for a bank in use in the chirp
buffer or the estimator, matrix index limit, the LOADED bits, RESET_FIT
and the counter).

6 Limitations
=============

The basis values are 18 bits, so the basis is orthonormal only to about
2^-17 per value. For S = 2,048 the constant basis value 2^17 / sqrt(2048) is
kept to about 1e-4, which biases c_0 by that fraction and sets the
residual's floor at about 1e-5 of the reference energy, for example 6 mrad
rms of noise under a 2 rad polynomial. A residual limit below that floor
rejects good fits.

The phase coefficients saturate when PHASE_SCALE x r exceeds what E can
hold (Harar-RSP Numeric Format, phase synthesizer). The host keeps
PHASE_SCALE within that range.

The block does not check that the host wrote every word of a bank before it
set the bank's LOADED bit. A bank set loaded with words never written since
reset is fitted from whatever the RAM holds there, and a host read of such
a word returns the same.

A host read of another sample of a basis bank in the cycle of a commit to
that bank is not served (3.3). The register file never issues one, and the
checker asserts it, but the tables do not enforce it.

The pairing of open records, close flags and reference-complete events
assumes that the extractor sees every chirp's open and close exactly once,
and the depth of the chirp queues assumes that a reference completes at most
CLOSE_TO_DONE cycles after its close. Both hold by the extractor's fixed
pipeline in ``hrs_top`` and are checked by assertions but not enforced.

The seed coefficients are kept by chirp-buffer entry, which relies on the
chirp buffer opening an entry again only after the fit of its last chirp
has arrived. The checker asserts that rule.
