# ----------------------------------------------------------------------------
# hrs_dma_burst.sby : AW, W and B channel proof tasks of the output DMA
# ----------------------------------------------------------------------------

# The proofs are k-induction: a base case of the given depth from reset and
# an induction step over the same number of cycles, with the lemmas of the
# wrapper making the properties inductive. The cover task shows that the
# subordinate and lane rules still reach the cases the proofs are about.
[tasks]
lanes_2 large prove
lanes_1 small prove
cover_2 large cover

[options]
timeout 1800
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
large: read_slang --no-synthesis-define -f rtl/hrs.f -G N_LANES=2 -G LOG2_NMAX=11 --top hrs_dma_burst_formal hrs_dma_burst_formal.sv
small: read_slang --no-synthesis-define -f rtl/hrs.f -G N_LANES=1 -G LOG2_NMAX=10 --top hrs_dma_burst_formal hrs_dma_burst_formal.sv
prep -top hrs_dma_burst_formal
memory_map

[files]
rtl ../../rtl
hrs_dma_burst_formal.sv
