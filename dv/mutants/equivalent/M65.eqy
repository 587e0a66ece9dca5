# The room is 16 bits wide, so the narrower cast of 18 bits keeps every value and the reserve test
# is unchanged. The fixed, assured, stage, grant and round steps are the same on both sides and are
# compared at their pins only.
[gold]
read_slang -D SYNTHESIS gold/rtl/olv_pkg.sv gold/rtl/olv_gp_fixed.sv gold/rtl/olv_gp_assured.sv gold/rtl/olv_sp_stage.sv gold/rtl/olv_sp_grant.sv gold/rtl/olv_sweep_round.sv gold/rtl/olv_sweep_charge.sv --top olv_sweep_charge --keep-hierarchy
blackbox olv_gp_* olv_sp_* olv_sweep_round*
prep -flatten -top olv_sweep_charge
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/olv_pkg.sv gate/rtl/olv_gp_fixed.sv gate/rtl/olv_gp_assured.sv gate/rtl/olv_sp_stage.sv gate/rtl/olv_sp_grant.sv gate/rtl/olv_sweep_round.sv gate/rtl/olv_sweep_charge.sv --top olv_sweep_charge --keep-hierarchy
blackbox olv_gp_* olv_sp_* olv_sweep_round*
prep -flatten -top olv_sweep_charge
memory_map

[strategy sat]
use sat
depth 5
