[tasks]
cover
prove
bmc

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . plk_reg.v plk_ctx.v plk_ctx_row.v plk_ctx_hist.v plk_out.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_reg.sv plk_formal_props.sv --top plk_fv_reg
hierarchy -top plk_fv_reg
proc
setundef -zero
prep -top plk_fv_reg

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
plk_fv_reg.sv
plk_formal_props.sv
