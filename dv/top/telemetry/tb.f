-f rtl/telemetry.f
dv/common/rdm_tb_regs_pkg.sv
dv/common/rdm_tb_pkg.sv
dv/common/rdm_tb_if.sv
dv/common/rdm_tb_sync_check.sv
dv/top/telemetry/rdm_tb_telemetry.sv
dv/model/rdm_dpi.c
dv/model/rdm_chan.c
dv/model/rdm_frame.c
dv/model/rdm_rx_float.c
dv/model/rdm_demap.c
dv/model/rdm_units.c
dv/model/rdm_regmap.c
dv/model/rdm_ctrl.c
dv/model/rdm_eq.c
dv/model/rdm_track.c
dv/model/rdm_carrier_ff.c
dv/model/rdm_sync.c
+define+RDM_TB_TRACK_PROBE=u_dut.u_top.u_carrier.u_track
