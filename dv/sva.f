dv/sva/lsbf_ingest_sva.sv
