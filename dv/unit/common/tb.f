rtl/kz_fifo.sv
rtl/kz_ram_1p.sv
rtl/kz_ram_2p.sv
rtl/kz_rst_sync.sv
rtl/kz_icg.sv
rtl/sva/kz_fifo_chk.sv
dv/unit/common/kz_fifo_scb.sv
dv/unit/common/kz_ram_1p_scb.sv
dv/unit/common/kz_ram_2p_scb.sv
dv/unit/common/tb.sv
