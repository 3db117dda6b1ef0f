# ----------------------------------------------------------------------------
# hrs_dma_lane.sby : burst cutting proof task of one DMA lane
# ----------------------------------------------------------------------------

# k-induction over the depth below, carried by the wrapper's lemmas; the
# cover task shows that the block rule still reaches the cases proved.
[tasks]
full prove
cover cover

[options]
timeout 1800
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

# The staging RAM is cut, so its read data is free; the proofs look at the
# pushes into staging and into the burst queue, and at the queue heads.
[script]
read_slang --no-synthesis-define -f rtl/hrs.f --blackboxed-module hrs_ram_1r1w --top hrs_dma_lane_formal hrs_dma_lane_formal.sv
cutpoint -blackbox
prep -top hrs_dma_lane_formal
memory_map

[files]
rtl ../../rtl
hrs_dma_lane_formal.sv
