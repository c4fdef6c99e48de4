rtl/backend/cbg_backend_write.sv
rtl/backend/cbg_backend_read.sv
rtl/backend/cbg_backend_dispatch.sv
rtl/backend/cbg_backend.sv
