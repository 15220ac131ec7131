# Resolve store proof and reach runs

[tasks]
prove
reach_list
reach_table

[options]
# k-induction, unbounded
prove: mode prove
prove: depth 2
# A job started with inserts in flight fills its list to CAP = 4, drops a
# look-0 detection and reads entry 3 back
reach_list: mode bmc
reach_list: depth 24
reach_list: expect fail
# Look 3 fills the eight slots of a range and drops a ninth detection there
reach_table: mode bmc
reach_table: depth 40
reach_table: expect fail
timeout 600

[engines]
prove: smtbmc yices
reach_list: abc bmc3
reach_table: abc bmc3

[script]
prove: read_slang -I rtl anm_ram_sp_flat.v rtl/anm_dres_store.v anm_dres_store_formal.sv --top anm_dres_store_formal -G REACH=0
reach_list: read_slang -I rtl anm_ram_sp_flat.v rtl/anm_dres_store.v anm_dres_store_formal.sv --top anm_dres_store_formal -G REACH=1
reach_table: read_slang -I rtl anm_ram_sp_flat.v rtl/anm_dres_store.v anm_dres_store_formal.sv --top anm_dres_store_formal -G REACH=2
prep -top anm_dres_store_formal
# Map the count memories before the AIGER export, because the trace
# conversion of abc fails on unmapped memories
reach_table: memory_map

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_dres_store.v rtl/anm_dres_store.v
anm_ram_sp_flat.v dv/formal/dres/anm_ram_sp_flat.v
anm_dres_store_formal.sv dv/formal/dres/anm_dres_store_formal.sv
