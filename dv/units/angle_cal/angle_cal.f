-f dv/units/angle_cal/angle_cal_rtl.f
-f dv/models/models.f
rtl/checkers/anm_angle_cal_chk.sv
dv/units/angle_cal/tb_anm_angle_cal.sv
