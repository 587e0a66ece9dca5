// Self-test of the receiver's line codes and reference model
rtl/usrx/olv_usrx_pkg.sv
dv/usrx/tb/olv_usrx_codec_pkg.sv
dv/usrx/tb/olv_usrx_model_pkg.sv
dv/usrx/unit/model/tb.sv
