-f dv/unit/bank/bank_bench.f
-G NUM_WAYS=16
-G NUM_MSHRS=16
-G NUM_SETS=32
+CYCLES=8000
dv/unit/bank/tb_iv_bank.sv
