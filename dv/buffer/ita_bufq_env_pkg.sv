// ita_bufq_env_pkg: the classes of the chained buffer and queue testbench (ita_bufq_chain_tb),
// one class per file, in dependency order.
package ita_bufq_env_pkg;
  typedef class ita_bufq_model;
  `include "ita_bufq_pkt.sv"
  `include "ita_bufq_copy.sv"
  `include "ita_bufq_admission.sv"
  `include "ita_bufq_model.sv"
  `include "ita_bufq_bus_driver.sv"
  `include "ita_bufq_dec_driver.sv"
  `include "ita_bufq_egress.sv"
  `include "ita_bufq_replicator.sv"
  `include "ita_bufq_env.sv"
endpackage
