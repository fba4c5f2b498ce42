Ibadan-CPU
==========

Ibadan-CPU is a dual-issue, in-order, seven-stage RV32IMAC real-time core complex with Zba, Zbb,
Zbs, Zbkb, Zicond, Zicsr, Zifencei and Zicbom, tightly coupled instruction and data memories with
SECDED, and AXI4 ports, for the firmware of SSD controllers.

.. toctree::
   :maxdepth: 2

   architecture
   integration
   interfaces
   registers
   pipeline
   fetch
   icache
   decode
   exec_units
   fpu
   lsu
   dcache
   csr
   irq
   pmp
   debug
   trace
   tcm
   fault
   lockstep
   coherence
   l2
   cluster
   common_cells
   refmodel
   verification
   testplan
   mutants
   implementation
   known_issues
