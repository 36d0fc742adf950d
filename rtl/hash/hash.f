rtl/hash/iv_hash_decide.sv
rtl/hash/iv_hash_update.sv
rtl/hash/iv_hash.sv
