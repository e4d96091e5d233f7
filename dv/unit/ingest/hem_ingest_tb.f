+incdir+rtl/include
rtl/hem_ingest.v
dv/checkers/hem_ingest_chk.sv
dv/unit/ingest/hem_ingest_tb.sv
