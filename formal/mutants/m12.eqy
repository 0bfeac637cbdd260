# m12: orm_cpr ring address wraps one word early. The ring, its pointers and
# the registers that compare them differ, so both netlists are cut at the
# signals that leave that block, which become inputs. m12.sby proves those
# signals equal in both designs, and every other net matches here. The seven
# sub-units are the same files in both trees and are kept as black boxes,
# whose inputs are compared, because their multiplier partitions take about
# 20 s each when flattened.

[gold]
read_slang -D SYNTHESIS -D ORM_REDUCED -I gold/rtl/pkg gold/rtl/pkg/orm_pkg.sv gold/rtl/common/orm_cordic_pkg.sv gold/rtl/common/orm_cordic.sv gold/rtl/common/orm_ram_1r1w.sv dv/macros/fakeregfile_128x64.v gold/rtl/cpr/orm_cpr_pkg.sv gold/rtl/cpr/orm_cpr_corr.sv gold/rtl/cpr/orm_cpr_raw.sv gold/rtl/cpr/orm_cpr_div.sv gold/rtl/cpr/orm_cpr_smooth.sv gold/rtl/cpr/orm_cpr_interp.sv gold/rtl/cpr/orm_cpr_rotate.sv gold/rtl/cpr/orm_cpr_pilot.sv gold/rtl/cpr/orm_cpr_nrg.sv gold/rtl/cpr/orm_cpr.sv --blackboxed-module orm_cpr_corr --blackboxed-module orm_cpr_raw --blackboxed-module orm_cpr_smooth --blackboxed-module orm_cpr_interp --blackboxed-module orm_cpr_rotate --blackboxed-module orm_cpr_pilot --blackboxed-module orm_cpr_nrg --top orm_cpr
prep -top orm_cpr
expose -input w:rd_word %a w:rd_flushed_r %a w:pending_r %a w:drain_r %a w:end_valid_r %a
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D ORM_REDUCED -I rtl/pkg rtl/pkg/orm_pkg.sv rtl/common/orm_cordic_pkg.sv rtl/common/orm_cordic.sv rtl/common/orm_ram_1r1w.sv dv/macros/fakeregfile_128x64.v rtl/cpr/orm_cpr_pkg.sv rtl/cpr/orm_cpr_corr.sv rtl/cpr/orm_cpr_raw.sv rtl/cpr/orm_cpr_div.sv rtl/cpr/orm_cpr_smooth.sv rtl/cpr/orm_cpr_interp.sv rtl/cpr/orm_cpr_rotate.sv rtl/cpr/orm_cpr_pilot.sv rtl/cpr/orm_cpr_nrg.sv rtl/cpr/orm_cpr.sv --blackboxed-module orm_cpr_corr --blackboxed-module orm_cpr_raw --blackboxed-module orm_cpr_smooth --blackboxed-module orm_cpr_interp --blackboxed-module orm_cpr_rotate --blackboxed-module orm_cpr_pilot --blackboxed-module orm_cpr_nrg --top orm_cpr
prep -top orm_cpr
expose -input w:rd_word %a w:rd_flushed_r %a w:pending_r %a w:drain_r %a w:end_valid_r %a
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 1
