# Read master with pools of 4 and 2 beats, 4 bursts outstanding, runs of up
# to 4 and 2 beats and one-bit data. The check is bounded at 15 cycles from
# reset. The reach task shows a page-crossing run, the burst limit and both
# clients delivering together inside that bound, and a tracked beat that
# arrives behind two earlier beats of its client.

[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 15
reach: mode cover
reach: depth 15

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
