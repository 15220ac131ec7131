# Equivalent because read client 2 is unused and never loads its tied length

[gold]
# Only anm_angle.v differs, so the units around the read master are black boxes
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_apb_front.v ROOT/rtl/anm_angle_regs.v ROOT/rtl/anm_angle_ctl.v ROOT/rtl/anm_angle_cal.v ROOT/rtl/anm_angle_fft.v ROOT/rtl/anm_angle_peak.v ROOT/rtl/anm_axi_wr.v ROOT/rtl/anm_axi_rd_buf.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_fifo.v ROOT/rtl/anm_axi_split.v ROOT/rtl/anm_axi_rd.v GOLD
prep -top anm_angle
# Flattened, so the tied ports are constants inside the split
flatten

[gate]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_apb_front.v ROOT/rtl/anm_angle_regs.v ROOT/rtl/anm_angle_ctl.v ROOT/rtl/anm_angle_cal.v ROOT/rtl/anm_angle_fft.v ROOT/rtl/anm_angle_peak.v ROOT/rtl/anm_axi_wr.v ROOT/rtl/anm_axi_rd_buf.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_fifo.v ROOT/rtl/anm_axi_split.v ROOT/rtl/anm_axi_rd.v GATE
prep -top anm_angle
flatten

# Client 2's command valid is tied low, so the split never accepts a
# command. Its command path up to its registers is left unmatched, so
# each register's next state is compared with the tie-off folded in.
[match anm_angle]
gold-nomatch u_axi_rd.rd2_cmd_valid
gate-nomatch u_axi_rd.rd2_cmd_valid
gold-nomatch u_axi_rd.rd2_cmd_beats
gate-nomatch u_axi_rd.rd2_cmd_beats
gold-nomatch u_axi_rd.cmd2_ok
gate-nomatch u_axi_rd.cmd2_ok
gold-nomatch u_axi_rd.u_split2.cmd_valid
gate-nomatch u_axi_rd.u_split2.cmd_valid
gold-nomatch u_axi_rd.u_split2.cmd_beats
gate-nomatch u_axi_rd.u_split2.cmd_beats
gold-nomatch u_axi_rd.u_split2.accept
gate-nomatch u_axi_rd.u_split2.accept
gold-nomatch u_axi_rd.u_split2.advance
gate-nomatch u_axi_rd.u_split2.advance
gold-nomatch u_axi_rd.u_split2.start_left
gate-nomatch u_axi_rd.u_split2.start_left
gold-nomatch u_axi_rd.u_split2.start_len
gate-nomatch u_axi_rd.u_split2.start_len
gold-nomatch u_axi_rd.u_split2.piece
gate-nomatch u_axi_rd.u_split2.piece
gold-nomatch u_axi_rd.u_split2.whole_piece
gate-nomatch u_axi_rd.u_split2.whole_piece

[strategy sat]
use sat
depth 2
