-f dv/unit/bank/bank_bench.f
+CYCLES=8000
+FILL_ERR=5
+RSP_READY=30
dv/unit/bank/tb_iv_bank.sv
