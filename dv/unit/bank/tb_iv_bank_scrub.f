-f dv/unit/bank/bank_bench.f
+CYCLES=8000
+FLIP=30
dv/unit/bank/tb_iv_bank.sv
