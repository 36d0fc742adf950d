-f dv/unit/bank/bank_bench.f
--two-state=random:7
--two-state-module iv_bank
+CYCLES=6000
dv/unit/bank/tb_iv_bank.sv
