# Read master at MAX_OUTSTANDING 4, pools of 8 and 4 beats, run queues of 4
# and 2, bursts of at most 4 beats (CELL_BEATS 4, BURST_BEATS 2), runs of 1
# to 7 beats and one-bit data. The prove task is unbounded: k-induction of
# depth 2 with the invariants of the harness. The reach task covers the burst
# limit with both clients delivering, a page-crossing run, a run cut inside a
# page, each error response, an error while unwinding and a drained unwind.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -I rtl rtl/anm_fifo.v rtl/anm_ram_sp.v rtl/anm_ram_1r1w.v rtl/anm_axi_split.v rtl/anm_axi_rd_buf.v rtl/anm_axi_rd.v anm_axi_rd_formal.sv --top anm_axi_rd_formal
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
