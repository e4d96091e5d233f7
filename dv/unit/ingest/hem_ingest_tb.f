+incdir+rtl/include
rtl/hem_ingest.v
dv/checkers/hem_ingest_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/ingest/hem_ingest_tb.sv
