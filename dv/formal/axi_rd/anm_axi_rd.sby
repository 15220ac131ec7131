# Read master at MAX_OUTSTANDING 4, pools of 8 and 4 beats, run queues of 4
# and 2, bursts of at most 4 beats for clients 0 and 1 and 2 beats for client
# 2 (CELL_BEATS 4, BURST_BEATS 2), runs of 1 to 7 beats on all three clients
# and one-bit data. The proof tasks are unbounded: k-induction of depth 2
# with the invariants of the harness. The cover tasks reach the burst limit
# with both pooled clients delivering and with all three IDs outstanding, a
# client passed over twice, page-crossing runs, a run cut inside a page, each
# error response, a clutter read error, an error while unwinding and a
# drained unwind. The wide tasks take MAX_OUTSTANDING 8 and pools of 8 beats.

[tasks]
prove proof
reach cover
prove_wide proof wide
reach_wide cover wide

[options]
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 16
timeout 900

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
~wide: read_slang -I rtl rtl/anm_fifo.v rtl/anm_ram_sp.v rtl/anm_ram_1r1w.v rtl/anm_axi_split.v rtl/anm_axi_rd_buf.v rtl/anm_axi_rd.v anm_axi_rd_formal.sv --top anm_axi_rd_formal
wide: read_slang -I rtl rtl/anm_fifo.v rtl/anm_ram_sp.v rtl/anm_ram_1r1w.v rtl/anm_axi_split.v rtl/anm_axi_rd_buf.v rtl/anm_axi_rd.v anm_axi_rd_formal.sv --top anm_axi_rd_formal -G MAXO=8 -G POOL0=8 -G POOL1=8
prep -top anm_axi_rd_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_fifo.v rtl/anm_fifo.v
rtl/anm_ram_sp.v rtl/anm_ram_sp.v
rtl/anm_ram_1r1w.v rtl/anm_ram_1r1w.v
rtl/anm_axi_split.v rtl/anm_axi_split.v
rtl/anm_axi_rd_buf.v rtl/anm_axi_rd_buf.v
rtl/anm_axi_rd.v rtl/anm_axi_rd.v
anm_axi_rd_formal.sv dv/formal/axi_rd/anm_axi_rd_formal.sv
