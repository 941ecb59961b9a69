[tasks]
bmc
prove unbounded
progress
pdr unbounded
cover unbounded

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 3
progress: mode prove
progress: depth 12
pdr: mode prove
cover: mode cover
cover: depth 24
multiclock off

[engines]
bmc: smtbmc yices
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL -D PLK_FV_BOUNDED -I . plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_out.sv plk_formal_props.sv --top plk_fv_out
unbounded: read_slang -D FORMAL -I . plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_out.sv plk_formal_props.sv --top plk_fv_out
progress: read_slang -D FORMAL -D PLK_FV_PROGRESS -D PLK_FV_CONTROL_ONLY -I . plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_out.sv plk_formal_props.sv --top plk_fv_out
hierarchy -top plk_fv_out
proc
setundef -zero
prep -top plk_fv_out
memory_map
opt -fast

[files]
../../rtl/include/plk_params.vh
../../rtl/include/plk_defs.vh
../../rtl/include/plk_regs.vh
../../rtl/plk_reg.v
../../rtl/plk_ctx.v
../../rtl/plk_ctx_row.v
../../rtl/plk_ctx_hist.v
../../rtl/plk_out.v
../../rtl/common/plk_ram_sp.v
../../rtl/common/plk_ram_1r1w.v
plk_fv_out.sv
plk_formal_props.sv
plk_fv_out_inv.svh
