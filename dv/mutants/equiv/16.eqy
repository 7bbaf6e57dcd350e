[gold]
read_slang {gold}/sm_pkg.sv {gold}/common/sm_fifo.sv {gold}/sm_admin_page.sv {gold}/sm_admin.sv --top sm_admin
prep -top sm_admin
memory_map
opt_clean -purge

[gate]
read_slang {gate}/sm_pkg.sv {gate}/common/sm_fifo.sv {gate}/sm_admin_page.sv {gate}/sm_admin.sv --top sm_admin
prep -top sm_admin
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 5
