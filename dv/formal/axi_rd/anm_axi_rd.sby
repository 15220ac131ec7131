[tasks]
bmc
prove
induct
reach

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
induct: mode prove
induct: depth 2
reach: mode cover
reach: depth 30

[engines]
bmc: abc bmc3
prove: abc pdr
induct: smtbmc yices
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
