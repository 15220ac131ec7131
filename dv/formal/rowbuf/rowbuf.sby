# Row buffer slot ownership at four slots on a four-row frame that reuses
# two slots. The check is bounded at 44 cycles with every det_room pattern.
# The reach task shows the frame finishing with all slots free inside the
# bound, so the bound holds the slot reuse.

[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 44
reach: mode cover
reach: depth 44

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang -I rtl anm_ram_sp_abstract.v rtl/anm_rowbuf.v anm_rowbuf_formal.sv --top anm_rowbuf_formal
prep -top anm_rowbuf_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_rowbuf.v rtl/anm_rowbuf.v
anm_ram_sp_abstract.v dv/formal/rowbuf/anm_ram_sp_abstract.v
anm_rowbuf_formal.sv dv/formal/rowbuf/anm_rowbuf_formal.sv
