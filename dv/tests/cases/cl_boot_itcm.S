/* cl_boot_itcm.S: start-up copy of a cluster program whose code runs from the core's ITCM
 * (ib_link_cluster_priv.ld). Runs from AXI memory: copies the words of the code image
 * (__itcm_load) to __itcm_start .. __itcm_end, zeroes the next 256 bytes (fetch runs ahead of
 * the code's last instruction into them; the ITCM starts with random contents), executes
 * FENCE.I and jumps to _start (crt0.S) in the ITCM. Uses t0 .. t3 only (crt0.S clears every
 * register). */
  .section .text.boot, "ax"
  .globl cl_boot
cl_boot:
  lui t0, %hi(__itcm_load)
  addi t0, t0, %lo(__itcm_load)
  lui t1, %hi(__itcm_start)
  addi t1, t1, %lo(__itcm_start)
  lui t2, %hi(__itcm_end)
  addi t2, t2, %lo(__itcm_end)
1:
  lw t3, 0(t0)
  sw t3, 0(t1)
  addi t0, t0, 4
  addi t1, t1, 4
  bltu t1, t2, 1b
  addi t2, t2, 256
2:
  sw zero, 0(t1)
  addi t1, t1, 4
  bltu t1, t2, 2b
  fence.i
  lui t0, %hi(_start)
  addi t0, t0, %lo(_start)
  jr t0
