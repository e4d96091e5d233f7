// Filter engine on the program in written order, which kf_engine_in_order.py writes
+incdir+build/kf_engine_in_order
-f dv/unit/kf_engine/kf_engine.f
