# STARTUP
	.section .text.start, "ax"
	.globl	_start
	.type	_start, @function
_start:
	.option	push
	.option	norelax
	la	gp, __global_pointer$
	.option	pop

# The program runs on its own stack in .bss rather than the one the loader
# provides, so every address is low and stays the same from run to run.
	la	sp, stack_top
	call	main

# EXIT
	li	a7, 93
	ecall
1:	j	1b
	.size	_start, . - _start

	.bss
	.balign	16
stack:
	.space	16384
stack_top:
