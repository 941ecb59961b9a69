[tasks]
pair_prove
cover ctx_only
pdr ctx_only
bmc ctx_only
prove ctx_only
progress
progress_inv
start
system
arbiter

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
prove: depth 20
system: mode bmc
system: depth 24
pair_prove: mode prove
pair_prove: depth 5
progress: mode prove
progress: depth 10
progress_inv: mode prove
progress_inv: depth 20
start: mode prove
start: depth 20
arbiter: mode prove
arbiter: depth 8
pdr: mode prove
cover: mode cover
cover: depth 90
multiclock off

[engines]
cover: smtbmc yices
bmc: smtbmc yices
prove: smtbmc yices
system: smtbmc yices
pair_prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
progress_inv: smtbmc yices
start: smtbmc yices
arbiter: smtbmc yices
pdr: abc pdr

[script]
ctx_only: read_slang -D FORMAL -I . -G WITH_OUT=0 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
progress: read_slang -D FORMAL -D PLK_FV_PROGRESS -D PLK_FV_ARBITER -I . -G WITH_OUT=0 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
progress_inv: read_slang -D FORMAL -D PLK_FV_PROGRESS -D PLK_FV_NO_BOUNDS -I . -G WITH_OUT=0 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
start: read_slang -D FORMAL -D PLK_FV_PROGRESS -D PLK_FV_START_ONLY -I . -G WITH_OUT=0 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
arbiter: read_slang -D FORMAL -D PLK_FV_ARBITER -I . -G WITH_OUT=0 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
system: read_slang -D FORMAL -D PLK_FV_BOUNDED -I . -G WITH_OUT=1 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
pair_prove: read_slang -D FORMAL -I . -G WITH_OUT=1 plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ctx.sv plk_formal_props.sv --top plk_fv_ctx
hierarchy -top plk_fv_ctx
proc
# Take what the prove, progress_inv and arbiter tasks prove as given
progress: chformal -assert2assume c:*a_inv_* c:*a_report_cancels c:*a_grant_* c:a_rr_last c:u_ctx.u_ctx_props.a_* c:*a_token_progress %d c:*a_close_progress %d
setundef -zero
prep -top plk_fv_ctx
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
plk_fv_ctx.sv
plk_formal_props.sv
plk_fv_out_inv.svh
