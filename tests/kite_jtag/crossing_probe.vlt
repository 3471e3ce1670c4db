`verilator_config
// Block builds of the harness: the crossing's nets readable from C++, for the
// response hold check of the bench.
public_flat_rd -module "kj_clk_master" -var "resp_*_reg"
public_flat_rd -module "kj_clk_master" -var "ack_reg"
public_flat_rd -module "kj_clk_master" -var "lost_reg"
public_flat_rd -module "kj_tck_req" -var "req_level_reg"
public_flat_rd -module "kj_tck_sync2" -var "*_reg"
// With one synchronizer per sys_status bit Verilator would keep the cell as a
// module of its own; inlined, the ack and lost flops keep their flat names.
inline -module "kj_tck_sync2"
