rtl/checkers/anm_handshake_chk.sv
