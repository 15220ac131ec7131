# Row buffer slot ownership at small sizes

[tasks]
prove
reach_frame
reach_restart
reach_blank

[options]
prove: mode prove
prove: depth 4
# A reach task passes when its goal shows up as a failed assertion within
# 100 cycles
reach_frame: mode bmc
reach_frame: depth 100
reach_frame: expect fail
reach_restart: mode bmc
reach_restart: depth 100
reach_restart: expect fail
reach_blank: mode bmc
reach_blank: depth 100
reach_blank: expect fail
timeout 600

[engines]
prove: smtbmc yices
reach_frame: abc bmc3
reach_restart: abc bmc3
reach_blank: abc bmc3

[script]
prove: read_slang -I rtl anm_ram_sp_empty.v rtl/anm_rowbuf.v anm_rowbuf_formal.sv --top anm_rowbuf_formal -G REACH=0
reach_frame: read_slang -I rtl anm_ram_sp_empty.v rtl/anm_rowbuf.v anm_rowbuf_formal.sv --top anm_rowbuf_formal -G REACH=1
reach_restart: read_slang -I rtl anm_ram_sp_empty.v rtl/anm_rowbuf.v anm_rowbuf_formal.sv --top anm_rowbuf_formal -G REACH=2
reach_blank: read_slang -I rtl anm_ram_sp_empty.v rtl/anm_rowbuf.v anm_rowbuf_formal.sv --top anm_rowbuf_formal -G REACH=3
prep -top anm_rowbuf_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_rowbuf.v rtl/anm_rowbuf.v
anm_ram_sp_empty.v dv/formal/rowbuf/anm_ram_sp_empty.v
anm_rowbuf_formal.sv dv/formal/rowbuf/anm_rowbuf_formal.sv
