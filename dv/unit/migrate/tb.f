rtl/kz_pkg.sv
rtl/kz_fifo.sv
rtl/kz_ram_1p.sv
rtl/kz_hot.sv
rtl/kz_tier.sv
rtl/kz_migrate_pkg.sv
rtl/kz_migrate.sv
rtl/kz_migrate_axi.sv
rtl/kz_migrate_list.sv
rtl/kz_migrate_ring.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_hot_chk.sv
rtl/sva/kz_tier_chk.sv
rtl/sva/kz_migrate_chk.sv
dv/unit/migrate/tb.sv
