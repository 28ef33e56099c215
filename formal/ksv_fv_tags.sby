[tasks]
prove
cache
cover
fill
fillcache
fillcover

[options]
prove: mode prove
prove: depth 4
cache: mode bmc
cache: depth 12
cover: mode cover
cover: depth 17
fill: mode prove
fill: depth 4
fillcache: mode bmc
fillcache: depth 12
fillcover: mode cover
fillcover: depth 16

[engines]
prove: smtbmc bitwuzla
cache: smtbmc bitwuzla
cover: smtbmc yices
fill: smtbmc bitwuzla
fillcache: smtbmc bitwuzla
fillcover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=0 -f files.f
cover: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=0 -f files.f
cache: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=1 -f files.f
fill: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=0 -G Fills=1 -f files.f
fillcover: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=0 -G Fills=1 -f files.f
fillcache: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_tags -G Cache=1 -G Fills=1 -f files.f
prep -top ksv_fv_tags

[files]
../rtl/ksv_pkg.sv
../rtl/ksv_fifo.sv
../rtl/ksv_ram_1r1w.sv
../rtl/ksv_credit.sv
../rtl/ksv_rr_arb.sv
../rtl/ksv_reg_slice.sv
../rtl/ksv_pick_first.sv
../rtl/ksv_gather_tags.sv
../rtl/ksv_gather_lookup.sv
../rtl/ksv_gather_dispatch.sv
../rtl/ksv_gather_fill.sv
../rtl/ksv_gather_issue.sv
../rtl/ksv_gather_return.sv
../rtl/ksv_gather.sv
ksv_fv_gather_check.sv
ksv_fv_tags.sv
[file files.f]
ksv_pkg.sv
ksv_fifo.sv
ksv_ram_1r1w.sv
ksv_credit.sv
ksv_rr_arb.sv
ksv_reg_slice.sv
ksv_pick_first.sv
ksv_gather_tags.sv
ksv_gather_lookup.sv
ksv_gather_dispatch.sv
ksv_gather_fill.sv
ksv_gather_issue.sv
ksv_gather_return.sv
ksv_gather.sv
ksv_fv_gather_check.sv
ksv_fv_tags.sv
