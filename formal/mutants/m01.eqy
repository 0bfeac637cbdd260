# m01: orm_ram_sp builds one more row of macros than the address needs. The
# extra row's read word goes to an element past the end of rd_word, which is
# dropped, and the read multiplexer still loops over the real rows. The job
# holds orm_ram_sp at the detector's shape and at every single-port shape of
# its unit test, with the macros as black boxes that match by name. The front
# end is told to accept the index past the end, which the language gives a
# defined value. The extra macros drive nothing, so the clean-up after reading
# removes them from the mutated copy.

[gold]
read_slang -Wno-index-oob -D SYNTHESIS -D ORM_REDUCED --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_256x32 gold/rtl/pkg/orm_pkg.sv gold/rtl/bcjr/orm_bcjr_pkg.sv gold/rtl/common/orm_ram_sp.sv formal/mutants/orm_formal_ram_sp_set.sv dv/macros/fakeram7_64x256.v dv/macros/fakeram7_128x64.v dv/macros/fakeram7_256x32.v -I gold/rtl/pkg --top orm_formal_ram_sp_set
prep -top orm_formal_ram_sp_set
memory_map
opt_clean -purge

[gate]
read_slang -Wno-index-oob -D SYNTHESIS -D ORM_REDUCED --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_256x32 rtl/pkg/orm_pkg.sv rtl/bcjr/orm_bcjr_pkg.sv rtl/common/orm_ram_sp.sv formal/mutants/orm_formal_ram_sp_set.sv dv/macros/fakeram7_64x256.v dv/macros/fakeram7_128x64.v dv/macros/fakeram7_256x32.v -I rtl/pkg --top orm_formal_ram_sp_set
prep -top orm_formal_ram_sp_set
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 2
