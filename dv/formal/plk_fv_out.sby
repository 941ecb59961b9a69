[tasks]
cover
bmc3
prove
pdr
bmc

[options]
prove: mode prove
prove: depth 12
pdr: mode prove
bmc: mode bmc
bmc: depth 40
bmc3: mode bmc
bmc3: depth 45
cover: mode cover
cover: depth 40
multiclock off

[engines]
cover: smtbmc yices
prove: smtbmc yices
pdr: abc pdr
bmc: smtbmc yices
bmc3: abc bmc3

[script]
read_slang -D FORMAL -I . plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_out.sv plk_formal_props.sv --top plk_fv_out
hierarchy -top plk_fv_out
proc
setundef -zero
prep -top plk_fv_out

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
