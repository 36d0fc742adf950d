-f dv/unit/bank/bank_bench.f
-G NUM_MSHRS=6
+CYCLES=8000
+PF_ROOM
dv/unit/bank/tb_iv_bank.sv
