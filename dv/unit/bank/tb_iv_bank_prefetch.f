-f dv/unit/bank/bank_bench.f
-G NUM_MSHRS=16
+CYCLES=8000
+PF=40
+HOT_SETS=1
dv/unit/bank/tb_iv_bank.sv
