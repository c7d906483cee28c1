+define+BS_Z=32
-f dv/tb_learner/tb_learner.f
