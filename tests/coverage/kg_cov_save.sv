// Simulation models with coverage: writes the model's coverage counts when its final() runs.
// Bound to the build's top module, named by KG_COV_TOP, so each model writes once.
module kg_cov_save;
  import "DPI-C" context function void kg_cov_save_write();
  final kg_cov_save_write();
endmodule

bind `KG_COV_TOP kg_cov_save u_kg_cov_save ();
