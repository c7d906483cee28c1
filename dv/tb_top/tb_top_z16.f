+define+BS_Z=16
-f dv/tb_top/tb_top.f
