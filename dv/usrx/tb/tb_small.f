-f rtl/usrx/olv_usrx.f
+define+USRX_SMALL
+incdir+dv/usrx/tb
dv/usrx/tb/olv_usrx_codec_pkg.sv
dv/usrx/tb/olv_usrx_model_pkg.sv
dv/usrx/tb/olv_usrx_if.sv
dv/usrx/tb/olv_usrx_env_pkg.sv
dv/usrx/tb/tb_top.sv
