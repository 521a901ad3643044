# The row changes only kz_migrate_axi, so the burst engine is compared alone.
# A new page starts only while no re-issue waits, so the re-issue count is
# zero wherever the changed sum is read.
[gold]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_migrate_pkg.sv rtl/kz_fifo.sv rtl/kz_migrate_axi.sv --top kz_migrate_axi
prep -top kz_migrate_axi
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

[gate]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_migrate_pkg.sv rtl/kz_fifo.sv build/mutants/M29/rtl/kz_migrate_axi.sv --top kz_migrate_axi
prep -top kz_migrate_axi
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

# room_new itself differs and only its use is equal, so it is not a partition,
# and the re-issue queue's valid and count stay with the count register they
# both come from.
[match kz_migrate_axi]
gold-nomatch room_new
gold-nomatch retry_valid
gold-nomatch retry_count
gate-nomatch room_new
gate-nomatch retry_valid
gate-nomatch retry_count

[strategy sat]
use sat
depth 1
