rtl/chunk_buf/cbg_chunk_buf_pool.sv
rtl/chunk_buf/cbg_chunk_buf.sv
