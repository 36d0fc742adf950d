-f dv/unit/bank/bank_bench.f
+CYCLES=8000
dv/unit/bank/tb_iv_bank.sv
