# Freestanding entry for the workload programs

  .section .text.start
  .globl _start
_start:
  # Use a private stack so that loaded stack addresses do not depend on the host
  la sp, stack_top
  call main

  # Exit through the Linux exit system call
  li a7, 93
  ecall

  .bss
  .balign 16
  .space 16384
stack_top:
