# Frame commit and coefficient commit on nbf_regs with activate_i free. The
# frame handed to line control equals the shadow as written, commit_o and
# stop_o pulse in the cycle after their CTRL write, and no shadow write can
# land in the commit cycle. A COEF_COMMIT that meets an activate leaves the
# activate with the earlier bank and stays pending. Properties span one clock
# under the APB protocol assumptions, so k-induction at depth 4 closes.
[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D NBF_FV_COMMIT --top nbf_regs_fv nbf_pkg.sv nbf_rst_retime.sv nbf_regs.sv nbf_regs_fv.sv
prep -top nbf_regs_fv

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_regs.sv
nbf_regs_fv.sv
