+define+BS_Z=16
-f dv/tb_learner/tb_learner.f
