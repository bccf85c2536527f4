# Unrolled loads of pseudo-random data, each from its own instruction

  .equ BLOCKS, 78
  .equ PER_BLOCK, 256

  .text
  .globl main
main:
  # Fill the buffer with xorshift64 values, using stores only
  la a0, buffer
  li a1, BLOCKS * PER_BLOCK
  li a2, 0x9e3779b97f4a7c15
fill:
  slli a3, a2, 13
  xor a2, a2, a3
  srli a3, a2, 7
  xor a2, a2, a3
  slli a3, a2, 17
  xor a2, a2, a3
  sd a2, 0(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, fill

  # Read every word once, mixing 2-byte and 4-byte instructions to spread the PCs
  la a0, buffer
  li a1, PER_BLOCK * 8
  li s0, 0
  .set block, 0
  .rept BLOCKS
  .set slot, 0
  .rept PER_BLOCK
  ld s1, slot * 8(a0)
  .if (slot + block) % 3 == 0
  xor s0, s0, s1
  .else
  add s0, s0, s1
  .endif
  .if (slot * 7 + block) % 5 == 0
  addi s0, s0, 1
  .endif
  .set slot, slot + 1
  .endr
  add a0, a0, a1
  .set block, block + 1
  .endr

  andi a0, s0, 1
  ret

  .bss
  .balign 8
buffer:
  .space BLOCKS * PER_BLOCK * 8
