# Program start and exit

  .section .text.start, "ax"
  .globl _start
_start:
  # Set gp without relaxation, since relaxation would use gp itself
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop

  # Use a stack in .bss so that every address comes from the ELF image
  la sp, program_stack_top
  call main

  # Exit with the return value of main
  li a7, 93
  ecall
1:
  j 1b

  .bss
  .balign 64
program_stack:
  .space 4096
program_stack_top:
