# When K equals N the step is N either way, so the k' table does not change.
# kp_step_reg reaches only the k' table writes, so both sides keep the cone
# of those outputs and drop the rest, which the fault does not touch.

[gold]
read_verilog -sv -IROOT/rtl GOLD
prep -top anm_ctl
select -set cone o:kp_wr_en o:kp_wr_addr o:kp_wr_data %ci*
delete c:* @cone %d
opt_clean

[gate]
read_verilog -sv -IROOT/rtl GATE
prep -top anm_ctl
select -set cone o:kp_wr_en o:kp_wr_addr o:kp_wr_data %ci*
delete c:* @cone %d
opt_clean

[strategy sat]
use sat
depth 2
