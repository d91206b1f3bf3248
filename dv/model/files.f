../tb/lint.vlt
../../rtl/hii_pkg.sv
hii_iss.sv
../tb/tb_image_pkg.sv
test_iss.sv
../tb/tb_share_pkg.sv
test_share.sv
