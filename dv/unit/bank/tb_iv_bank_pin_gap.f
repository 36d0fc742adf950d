-f dv/unit/bank/bank_bench.f
+PIN_GAP
+CYCLES=2000
dv/unit/bank/tb_iv_bank.sv
