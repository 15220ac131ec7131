# Row buffer slot ownership at 8 slots with any legal job of 1 to 4 looks,
# R up to 16, D up to 12, Tr up to 4, Gr up to 2, W = max(Td+Gd, 1) up to 3
# and blanking on or off (with blanking every fill index is read back),
# cleared and restarted at any time, unwinding at any time, and free
# det_room, cm_room, blanking flags and source handshakes. prove: k-induction
# of depth 4, unbounded. The reach tasks fix a job of W = 3, D = 7, R = 3 and
# one look and expect their goal to fail within 100 cycles: the frame reuses
# slots and ends with all slots free, the same after a job cleared
# mid-frame, and the same with blanking on.

[tasks]
prove
reach_frame
reach_restart
reach_blank

[options]
prove: mode prove
prove: depth 4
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
