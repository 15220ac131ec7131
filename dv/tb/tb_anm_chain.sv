// Chained testbench: anm_cfar and then anm_angle on one memory image

`define TB_CHAIN
`define TB_ANGLE_TOP tb_anm_chain
`include "tb_anm_angle.sv"
