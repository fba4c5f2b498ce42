// ib_gen_pkg: machine-code encoder and constrained-random program generator.
package ib_gen_pkg;

  import ib_env_pkg::ib_mem_image;

  `include "ib_insn_enc.sv"
  `include "ib_rand_prog.sv"

endpackage : ib_gen_pkg
