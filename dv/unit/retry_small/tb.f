-f dv/unit/retry/tb.f
dv/unit/retry_small/tb_retry_small.sv
