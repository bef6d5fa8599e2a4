-f rtl/ilc.f
+define+ILC_TB_PASS_PROBE
+define+ILC_TB_GRANT_PROBE
+define+ILC_TB_PARK_PROBE
+define+ILC_TB_XOR_SVA
dv/top/ilc_tb_dpi_pkg.sv
dv/top/ilc_tb_env_pkg.sv
dv/top/ilc_tb_cover_pkg.sv
dv/top/ilc_tb_nand.sv
dv/top/ilc_tb_order_mon.sv
dv/top/ilc_tb_sb.sv
dv/top/ilc_tb_phy.sv
dv/top/ilc_tb_axi_mem.sv
dv/top/ilc_tb_if.sv
dv/top/ilc_tb_axil.sv
dv/top/ilc_tb_grant.sv
dv/top/ilc_tb_park.sv
dv/top/ilc_tb_xor_sva_pkg.sv
dv/top/ilc_tb_xor_sva.sv
dv/top/ilc_tb_lease_pkg.sv
dv/top/ilc_tb_lease.sv
dv/top/ilc_tb_fw.sv
dv/top/ilc_tb_tests.sv
dv/top/ilc_tb_tests_dec.sv
dv/top/ilc_tb_tests_ctl.sv
dv/top/ilc_tb_tests_rcv.sv
dv/top/ilc_tb_tests_mbx.sv
dv/top/ilc_tb_tests_mbx_iso.sv
dv/top/ilc_tb_tests_mbx_rand.sv
dv/top/ilc_tb_tests_fill.sv
dv/top/ilc_tb_tests_park.sv
dv/top/ilc_tb_tests_xor.sv
dv/top/ilc_tb_tests_slot.sv
dv/top/ilc_tb_tests_qctl.sv
dv/top/ilc_tb_tests_werr.sv
dv/top/ilc_tb_tests_order.sv
dv/top/ilc_tb_tests_order_rand.sv
dv/top/ilc_tb_cover.sv
dv/top/tb_top.sv
dv/model/ilc_model.c
dv/model/ilc_nand_model.c
dv/model/ilc_sb.c
