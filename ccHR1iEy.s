	.file	"mz_model.c"
	.text
	.type	row_put, @function
row_put:
.LFB49:
	.cfi_startproc
	movl	%esi, %r9d
	movl	%ecx, %r8d
	testl	%edx, %edx
	jle	.L1
	movl	$0, %eax
	movl	$1, %r10d
	jmp	.L4
.L3:
	addl	$1, %eax
	cmpl	%eax, %edx
	je	.L1
.L4:
	btl	%eax, %r8d
	jnc	.L3
	leal	(%rax,%r9), %ecx
	leal	31(%rcx), %esi
	testl	%ecx, %ecx
	cmovns	%ecx, %esi
	sarl	$5, %esi
	movslq	%esi, %rsi
	movl	%r10d, %r11d
	sall	%cl, %r11d
	orl	%r11d, (%rdi,%rsi,4)
	jmp	.L3
.L1:
	ret
	.cfi_endproc
.LFE49:
	.size	row_put, .-row_put
	.type	segment_of, @function
segment_of:
.LFB92:
	.cfi_startproc
	cmpl	$7, %edi
	ja	.L7
	movl	%edi, %eax
	leaq	.L9(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L9:
	.long	.L7-.L9
	.long	.L14-.L9
	.long	.L13-.L9
	.long	.L12-.L9
	.long	.L15-.L9
	.long	.L10-.L9
	.long	.L8-.L9
	.long	.L8-.L9
	.text
.L14:
	movl	%edi, %eax
	ret
.L13:
	testl	%esi, %esi
	movl	$3, %eax
	cmove	%edi, %eax
	ret
.L12:
	testl	%esi, %esi
	movl	$2, %eax
	cmove	%edi, %eax
	ret
.L10:
	movl	$6, %eax
	ret
.L8:
	movl	$7, %eax
	ret
.L7:
	movl	$0, %eax
	ret
.L15:
	movl	$5, %eax
	ret
	.cfi_endproc
.LFE92:
	.size	segment_of, .-segment_of
	.type	float_front_end, @function
float_front_end:
.LFB144:
	.cfi_startproc
	testl	%edx, %edx
	je	.L19
	pxor	%xmm0, %xmm0
	cvtsi2sdl	%esi, %xmm0
	movsd	88(%rdi), %xmm2
	movapd	%xmm2, %xmm3
	mulsd	.LC0(%rip), %xmm3
	movapd	%xmm0, %xmm1
	subsd	%xmm3, %xmm1
	mulsd	.LC1(%rip), %xmm0
	subsd	%xmm2, %xmm0
	movl	48(%rdi), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	pxor	%xmm3, %xmm3
	cvtsi2sdq	%rax, %xmm3
	divsd	%xmm3, %xmm0
	addsd	%xmm2, %xmm0
	movsd	%xmm0, 88(%rdi)
.L20:
	pxor	%xmm0, %xmm0
	cvtsi2sdl	44(%rdi), %xmm0
	mulsd	%xmm1, %xmm0
	mulsd	.LC2(%rip), %xmm0
	ret
.L19:
	movsd	.LC0(%rip), %xmm0
	mulsd	88(%rdi), %xmm0
	pxor	%xmm1, %xmm1
	subsd	%xmm0, %xmm1
	jmp	.L20
	.cfi_endproc
.LFE144:
	.size	float_front_end, .-float_front_end
	.type	float_echo_half, @function
float_echo_half:
.LFB145:
	.cfi_startproc
	subq	$2960, %rsp
	.cfi_def_cfa_offset 2968
	movl	%esi, %r9d
	movl	%edx, %esi
	movsd	%xmm0, -120(%rsp)
	movslq	%r9d, %rcx
	leaq	(%rcx,%rcx,2), %r10
	salq	$10, %r10
	leaq	(%rdi,%r10), %r8
	movl	$0, %eax
	leaq	-112(%rsp), %rdx
.L23:
	movsd	9320(%r8,%rax), %xmm0
	movsd	%xmm0, (%rdx,%rax)
	addq	$8, %rax
	cmpq	$3064, %rax
	jne	.L23
	leaq	96(%rdi,%r10), %rdx
	leaq	3168(%rdi,%r10), %r8
	leaq	0(,%rcx,4), %rax
	subq	%rax, %rcx
	salq	$10, %rcx
	movq	%rdx, %rax
	pxor	%xmm0, %xmm0
.L24:
	movsd	(%rax), %xmm1
	mulsd	6144(%rax,%rcx), %xmm1
	addsd	%xmm1, %xmm0
	addq	$8, %rax
	cmpq	%r8, %rax
	jne	.L24
	leaq	-120(%rsp), %rax
	leaq	2952(%rsp), %r8
	movslq	%r9d, %r9
	addq	$1938, %r9
	movsd	.LC4(%rip), %xmm2
	jmp	.L28
.L34:
	movsd	6152(%rdx,%rcx), %xmm1
.L27:
	mulsd	8(%rdi,%r9,8), %xmm1
	mulsd	%xmm2, %xmm1
	addsd	(%rdx), %xmm1
	movsd	%xmm1, (%rdx)
.L25:
	movsd	(%rax), %xmm1
	movsd	%xmm1, 9224(%rdx)
	addq	$8, %rax
	addq	$8, %rdx
	cmpq	%r8, %rax
	je	.L33
.L28:
	testl	%esi, %esi
	je	.L25
	cmpl	$1, 15528(%rdi)
	je	.L34
	movsd	(%rax), %xmm1
	jmp	.L27
.L33:
	mulsd	.LC0(%rip), %xmm0
	addq	$2960, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE145:
	.size	float_echo_half, .-float_echo_half
	.type	echo_pair_clear, @function
echo_pair_clear:
.LFB24:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movslq	%edi, %rbx
	imulq	$15696, %rbx, %rbx
	leaq	echoes(%rip), %rax
	addq	%rax, %rbx
	movl	$15696, %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	memset@PLT
	movl	$0, 15608(%rbx)
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE24:
	.size	echo_pair_clear, .-echo_pair_clear
	.type	rxd_clear, @function
rxd_clear:
.LFB101:
	.cfi_startproc
	movslq	%edi, %rsi
	imulq	$936, %rsi, %rdx
	leaq	rxds(%rip), %rax
	addq	%rax, %rdx
	movl	$117, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	$0, 772(%rdx)
	movl	$0, 816(%rdx)
	imulq	$15696, %rsi, %rsi
	leaq	echoes(%rip), %rax
	movl	15624(%rax,%rsi), %eax
	movl	%eax, 932(%rdx)
	ret
	.cfi_endproc
.LFE101:
	.size	rxd_clear, .-rxd_clear
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC5:
	.string	"mz_model: error: %s (pair %d, value %d)\n"
	.text
	.type	model_error, @function
model_error:
.LFB11:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%esi, %ecx
	movl	%edx, %r8d
	addl	$1, error_count(%rip)
	movq	stderr@GOTPCREL(%rip), %rax
	movq	(%rax), %rax
	movq	%rdi, %rdx
	leaq	.LC5(%rip), %rsi
	movq	%rax, %rdi
	movl	$0, %eax
	call	fprintf@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE11:
	.size	model_error, .-model_error
	.type	range_checked, @function
range_checked:
.LFB36:
	.cfi_startproc
	movl	%edi, %r9d
	movq	%rsi, %rdi
	cmpl	%ecx, %edx
	jl	.L44
	movl	$1, %eax
	cmpl	%r8d, %edx
	jg	.L44
	ret
.L44:
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%r9d, %esi
	call	model_error
	movl	$0, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE36:
	.size	range_checked, .-range_checked
	.type	tap_checked, @function
tap_checked:
.LFB46:
	.cfi_startproc
	movq	%rsi, %r8
	movl	%edx, %eax
	movl	%ecx, %edx
	cmpl	$1, %eax
	seta	%cl
	movl	%edx, %esi
	shrl	$31, %esi
	orb	%sil, %cl
	jne	.L53
	movslq	%edi, %rsi
	movq	%rsi, %rcx
	salq	$4, %rcx
	subq	%rsi, %rcx
	leaq	echo_configs(%rip), %rsi
	movl	52(%rsi,%rcx,4), %ecx
	leal	(%rcx,%rcx,2), %ecx
	sall	$3, %ecx
	movl	$1, %esi
	cmpl	%edx, %ecx
	jle	.L53
	movl	%esi, %eax
	ret
.L53:
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	cmpl	$2, %eax
	cmovnb	%eax, %edx
	movl	%edi, %esi
	movq	%r8, %rdi
	call	model_error
	movl	$0, %esi
	movl	%esi, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE46:
	.size	tap_checked, .-tap_checked
	.globl	mz_model_nlms_seed
	.type	mz_model_nlms_seed, @function
mz_model_nlms_seed:
.LFB18:
	.cfi_startproc
	cmpl	$63, %edi
	ja	.L59
	movslq	%edi, %rdi
	leaq	seed_table(%rip), %rax
	movl	(%rax,%rdi,4), %eax
	ret
.L59:
	movl	$-1, %eax
	ret
	.cfi_endproc
.LFE18:
	.size	mz_model_nlms_seed, .-mz_model_nlms_seed
	.section	.rodata.str1.8
	.align 8
.LC6:
	.string	"mz_model_nlms_recip: divisor not 1 to 2^24 - 1"
	.text
	.globl	mz_model_nlms_recip
	.type	mz_model_nlms_recip, @function
mz_model_nlms_recip:
.LFB19:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$48, %rsp
	.cfi_def_cfa_offset 64
	movl	%edi, %edx
	movq	%rsi, %rbx
	pxor	%xmm0, %xmm0
	movaps	%xmm0, (%rsp)
	movaps	%xmm0, 16(%rsp)
	movl	$0, 32(%rsp)
	leal	-1(%rdi), %eax
	cmpl	$16777214, %eax
	ja	.L70
	movl	$22, %eax
	shrl	$23, %edi
	jne	.L71
.L63:
	movl	%eax, %ecx
	subl	$1, %eax
	movl	%edx, %esi
	shrl	%cl, %esi
	testl	%esi, %esi
	je	.L63
	movl	%ecx, (%rsp)
.L64:
	movl	$23, %eax
	subl	%ecx, %eax
	movl	%eax, %ecx
	sall	%cl, %edx
	movl	%edx, 4(%rsp)
	movl	%edx, %eax
	shrl	$17, %eax
	andl	$63, %eax
	leaq	seed_table(%rip), %rcx
	movl	(%rcx,%rax,4), %eax
	movl	%eax, 8(%rsp)
	movl	%edx, %esi
	shrl	$8, %esi
	imull	%eax, %esi
	movl	%esi, 12(%rsp)
	movl	$67108864, %ecx
	subl	%esi, %ecx
	movl	%ecx, 16(%rsp)
	movl	%eax, %eax
	movl	%ecx, %ecx
	imulq	%rcx, %rax
	addq	$65536, %rax
	shrq	$17, %rax
	movl	%eax, 20(%rsp)
	movl	%eax, %eax
	movl	%edx, %edx
	imulq	%rax, %rdx
	shrq	$11, %rdx
	movl	%edx, 24(%rsp)
	movl	$-2147483648, %ecx
	subl	%edx, %ecx
	movl	%ecx, 28(%rsp)
	movl	%ecx, %ecx
	imulq	%rcx, %rax
	addq	$134217728, %rax
	shrq	$28, %rax
	movl	%eax, %edx
	movl	%eax, 32(%rsp)
	testq	%rbx, %rbx
	je	.L60
	movdqa	(%rsp), %xmm1
	movups	%xmm1, (%rbx)
	movdqa	16(%rsp), %xmm2
	movups	%xmm2, 16(%rbx)
	movl	%eax, 32(%rbx)
.L60:
	movl	%edx, %eax
	addq	$48, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L70:
	.cfi_restore_state
	movl	$-1, %esi
	leaq	.LC6(%rip), %rdi
	call	model_error
	movl	$0, %edx
	testq	%rbx, %rbx
	je	.L60
	movdqa	(%rsp), %xmm3
	movups	%xmm3, (%rbx)
	movdqa	16(%rsp), %xmm4
	movups	%xmm4, 16(%rbx)
	movl	32(%rsp), %eax
	movl	%eax, 32(%rbx)
	jmp	.L60
.L71:
	movl	$23, (%rsp)
	movl	$23, %ecx
	jmp	.L64
	.cfi_endproc
.LFE19:
	.size	mz_model_nlms_recip, .-mz_model_nlms_recip
	.globl	mz_model_nlms_gain
	.type	mz_model_nlms_gain, @function
mz_model_nlms_gain:
.LFB20:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$48, %rsp
	.cfi_def_cfa_offset 64
	movl	%edi, %ebx
	movl	%esi, %edi
	movq	%rsp, %rsi
	call	mz_model_nlms_recip@PLT
	movl	32(%rsp), %eax
	testl	%eax, %eax
	je	.L72
	movzwl	%bx, %edi
	movl	%eax, %eax
	imulq	%rax, %rdi
	salq	$11, %rdi
	movl	(%rsp), %eax
	testl	%eax, %eax
	jle	.L74
	leal	-1(%rax), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	addq	%rdx, %rdi
	movl	%eax, %ecx
	shrq	%cl, %rdi
.L74:
	cmpq	$268435455, %rdi
	movl	$268435455, %eax
	cmovbe	%edi, %eax
.L72:
	addq	$48, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE20:
	.size	mz_model_nlms_gain, .-mz_model_nlms_gain
	.globl	mz_model_asr64
	.type	mz_model_asr64, @function
mz_model_asr64:
.LFB59:
	.cfi_startproc
	movq	%rdi, %rax
	movl	%esi, %ecx
	sarq	%cl, %rax
	ret
	.cfi_endproc
.LFE59:
	.size	mz_model_asr64, .-mz_model_asr64
	.globl	mz_model_nlms_power
	.type	mz_model_nlms_power, @function
mz_model_nlms_power:
.LFB21:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	movslq	%esi, %rdi
	imulq	%rdi, %rdi
	salq	$9, %rdi
	movl	%ebx, %eax
	subq	%rax, %rdi
	movl	%edx, %esi
	call	mz_model_asr64@PLT
	addl	%ebx, %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE21:
	.size	mz_model_nlms_power, .-mz_model_nlms_power
	.globl	mz_model_ec_delta
	.type	mz_model_ec_delta, @function
mz_model_ec_delta:
.LFB22:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%edi, %edi
	movslq	%esi, %rsi
	imulq	%rsi, %rdi
	addq	$524288, %rdi
	movl	$20, %esi
	call	mz_model_asr64@PLT
	movq	$-8388608, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$8388607, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE22:
	.size	mz_model_ec_delta, .-mz_model_ec_delta
	.type	echo_half, @function
echo_half:
.LFB29:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$3240, %rsp
	.cfi_def_cfa_offset 3296
	movq	%rdi, %rbx
	movl	%edx, %r12d
	movl	%r9d, 20(%rsp)
	movq	3312(%rsp), %rbp
	leal	(%rsi,%rsi,2), %eax
	leal	0(,%rax,8), %r15d
	movl	%ecx, 1568(%rsp)
	movl	%r8d, 32(%rsp)
	cmpl	$1, %r15d
	jle	.L85
	movl	%r15d, %edi
	movslq	%edx, %rax
	leaq	(%rax,%rax,2), %rdx
	salq	$9, %rdx
	addq	%rbx, %rdx
	movl	$1, %eax
.L86:
	movl	3068(%rdx,%rax,4), %ecx
	movl	%ecx, 1568(%rsp,%rax,4)
	movl	6140(%rdx,%rax,4), %ecx
	movl	%ecx, 32(%rsp,%rax,4)
	addq	$1, %rax
	cmpq	%rdi, %rax
	jne	.L86
.L85:
	movl	$0, 0(%rbp)
	movslq	%esi, %rax
	leaq	0(,%rax,4), %r10
	movslq	%r12d, %r12
	leaq	(%r12,%r12,2), %r11
	salq	$7, %r11
	movl	$0, %ecx
	movl	$0, %edi
	leaq	1568(%rsp), %r13
	movq	%rax, 24(%rsp)
	movq	%r12, %r8
	jmp	.L87
.L88:
	movq	%rax, 3104(%rsp,%rdx,2)
	addq	$4, %rdx
	cmpq	%rdx, %r10
	je	.L116
.L92:
	movslq	(%r14,%rdx), %rax
	movslq	(%r12,%rdx), %rcx
	imulq	%rcx, %rax
	testl	%edi, %edi
	je	.L88
	addq	3104(%rsp,%rdx,2), %rax
	movq	%rax, %rcx
	movabsq	$-549755813888, %rax
	cmpq	%rax, %rcx
	cmovge	%rcx, %rax
	movabsq	$549755813887, %r9
	cmpq	%r9, %rax
	cmovg	%r9, %rax
	cmpq	%rax, %rcx
	je	.L89
	movl	$1, 0(%rbp)
.L89:
	cmpq	%rax, %rcx
	jle	.L90
	addl	$1, 15680(%rbx)
.L90:
	cmpq	%rax, %rcx
	jge	.L88
	addl	$1, 15684(%rbx)
	jmp	.L88
.L116:
	movl	8(%rsp), %ecx
.L95:
	addl	$1, %edi
	addl	%esi, %ecx
	cmpl	$24, %edi
	je	.L93
.L87:
	testl	%esi, %esi
	jle	.L95
	movslq	%ecx, %rax
	leaq	(%rax,%r11), %rdx
	leaq	(%rbx,%rdx,4), %r14
	leaq	0(%r13,%rax,4), %r12
	movl	$0, %edx
	movl	%ecx, 8(%rsp)
	jmp	.L92
.L93:
	movq	24(%rsp), %rax
	movq	%r8, %r12
	testl	%esi, %esi
	jle	.L110
	leaq	3104(%rsp), %rdx
	leaq	(%rdx,%rax,8), %rcx
	movl	$0, %eax
.L97:
	addq	(%rdx), %rax
	addq	$8, %rdx
	cmpq	%rdx, %rcx
	jne	.L97
.L96:
	leaq	32768(%rax), %rdi
	movl	$16, %esi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	movq	$-524288, %rax
	cmpq	%rax, %rdx
	cmovge	%rdx, %rax
	movl	$524287, %ecx
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	cmpq	%rdx, %rax
	je	.L98
	movl	$1, 0(%rbp)
	jge	.L99
	addl	$1, 15688(%rbx)
.L99:
	cmpq	%rdx, %rax
	jle	.L98
	addl	$1, 15692(%rbx)
.L98:
	testl	%r15d, %r15d
	jle	.L108
	leaq	(%r12,%r12,2), %rbp
	salq	$9, %rbp
	addq	%rbx, %rbp
	movslq	%r15d, %r15
	salq	$2, %r15
	movl	$0, %r12d
	movslq	3304(%rsp), %rsi
	movq	%rsi, 8(%rsp)
	movq	%rax, 24(%rsp)
	jmp	.L107
.L110:
	movl	$0, %eax
	jmp	.L96
.L100:
	cmpl	$0, 20(%rsp)
	je	.L101
	cmpl	$1, 3296(%rsp)
	je	.L117
	movl	32(%rsp,%r12), %edi
.L103:
	movslq	%edi, %rdi
	movq	8(%rsp), %rax
	imulq	%rax, %rdi
	addq	$131072, %rdi
	movl	$18, %esi
	call	mz_model_asr64@PLT
	movslq	%r14d, %rdx
	addq	%rax, %rdx
	movq	$-33554432, %rax
	cmpq	%rax, %rdx
	cmovge	%rdx, %rax
	movl	$33554431, %ecx
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	movl	%eax, %r14d
	movslq	%eax, %rcx
	cmpq	%rdx, %rcx
	je	.L104
	movq	3328(%rsp), %rsi
	addl	$1, (%rsi)
.L104:
	cmpq	%rdx, %rax
	jge	.L105
	addl	$1, 15672(%rbx)
.L105:
	cmpq	%rdx, %rax
	jle	.L106
	addl	$1, 15676(%rbx)
.L106:
	movq	3320(%rsp), %rax
	addl	$1, (%rax)
.L101:
	movl	%r14d, 0(%r13)
	movl	1568(%rsp,%r12), %eax
	movl	%eax, 3072(%r13)
	movl	32(%rsp,%r12), %eax
	movl	%eax, 6144(%r13)
	addq	$4, %rbp
	addq	$4, %r12
	cmpq	%r12, %r15
	je	.L118
.L107:
	movq	%rbp, %r13
	movl	0(%rbp), %r14d
	cmpl	$0, 9216(%rbp)
	je	.L100
	movl	12288(%rbp), %r14d
	movl	$0, 9216(%rbp)
	jmp	.L101
.L117:
	movl	3072(%rbp), %edi
	jmp	.L103
.L118:
	movq	24(%rsp), %rax
.L108:
	addq	$3240, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE29:
	.size	echo_half, .-echo_half
	.type	front_end, @function
front_end:
.LFB28:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %r12
	movq	%rsi, %r13
	testl	%ecx, %ecx
	je	.L123
	movslq	%edx, %rbp
	movq	15568(%rdi), %rax
	leaq	32768(%rax), %rdi
	movl	$16, %esi
	call	mz_model_asr64@PLT
	movq	%rbp, %rbx
	subq	%rax, %rbx
	movq	$-32768, %rax
	cmpq	%rax, %rbx
	cmovl	%rax, %rbx
	movl	$32767, %eax
	cmpq	%rax, %rbx
	cmovg	%rax, %rbx
	movl	48(%r13), %esi
	movq	%rbp, %rdx
	salq	$16, %rdx
	subq	15568(%r12), %rdx
	movq	%rdx, %rdi
	call	mz_model_asr64@PLT
	addq	%rax, 15568(%r12)
	jmp	.L122
.L123:
	movq	15568(%rdi), %rdi
	addq	$32768, %rdi
	movl	$16, %esi
	call	mz_model_asr64@PLT
	negq	%rax
	movq	%rax, %rbx
	movq	$-32768, %rax
	cmpq	%rax, %rbx
	cmovl	%rax, %rbx
	movl	$32767, %eax
	cmpq	%rax, %rbx
	cmovg	%rax, %rbx
.L122:
	movslq	44(%r13), %rdi
	imulq	%rbx, %rdi
	addq	$512, %rdi
	movl	$10, %esi
	call	mz_model_asr64@PLT
	movq	$-524288, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$524287, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE28:
	.size	front_end, .-front_end
	.type	filtered_symbol, @function
filtered_symbol:
.LFB31:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	15488(%rdi), %rax
	leaq	15552(%rdi), %r9
	movl	$0, %ecx
	movslq	%esi, %rsi
.L127:
	leaq	(%rax,%rax), %rdx
	subq	%rdi, %rdx
	movslq	-15616(%rdx,%rsi,4), %rdx
	movslq	(%rax), %r8
	imulq	%r8, %rdx
	addq	%rdx, %rcx
	addq	$4, %rax
	cmpq	%r9, %rax
	jne	.L127
	leaq	131072(%rcx), %rdi
	movl	$18, %esi
	call	mz_model_asr64@PLT
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE31:
	.size	filtered_symbol, .-filtered_symbol
	.type	echo_decision, @function
echo_decision:
.LFB32:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	cmpl	$2, 15596(%rdi)
	je	.L133
.L131:
	movl	$0, %esi
	movq	%rbx, %rdi
	call	filtered_symbol
	movl	%eax, 15644(%rbx)
	movl	$1, %esi
	movq	%rbx, %rdi
	call	filtered_symbol
	movl	%eax, 15648(%rbx)
	movl	15644(%rbx), %edx
	movl	%edx, 15552(%rbx)
	movl	15556(%rbx), %edx
	movl	%edx, 15560(%rbx)
	movl	%eax, 15556(%rbx)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L133:
	.cfi_restore_state
	sall	$3, %esi
	movl	15584(%rdi), %edi
	call	mz_model_ec_delta@PLT
	movl	%eax, 15588(%rbx)
	movl	%eax, 15592(%rbx)
	jmp	.L131
	.cfi_endproc
.LFE32:
	.size	echo_decision, .-echo_decision
	.globl	mz_model_wrap12
	.type	mz_model_wrap12, @function
mz_model_wrap12:
.LFB60:
	.cfi_startproc
	movq	%rdi, %rax
	salq	$20, %rax
	sarl	$20, %eax
	ret
	.cfi_endproc
.LFE60:
	.size	mz_model_wrap12, .-mz_model_wrap12
	.globl	mz_model_sext16
	.type	mz_model_sext16, @function
mz_model_sext16:
.LFB61:
	.cfi_startproc
	movq	%rdi, %rax
	salq	$16, %rax
	sarl	$16, %eax
	ret
	.cfi_endproc
.LFE61:
	.size	mz_model_sext16, .-mz_model_sext16
	.globl	mz_model_sat16
	.type	mz_model_sat16, @function
mz_model_sat16:
.LFB62:
	.cfi_startproc
	movl	$32767, %eax
	cmpq	$32767, %rdi
	jg	.L136
	cmpq	$-32768, %rdi
	movl	$-32768, %eax
	cmovge	%edi, %eax
.L136:
	ret
	.cfi_endproc
.LFE62:
	.size	mz_model_sat16, .-mz_model_sat16
	.globl	mz_model_crc16_bit
	.type	mz_model_crc16_bit, @function
mz_model_crc16_bit:
.LFB63:
	.cfi_startproc
	leal	(%rdi,%rdi), %eax
	movzwl	%ax, %eax
	shrl	$15, %edi
	xorl	%esi, %edi
	movl	%eax, %edx
	xorl	$4129, %edx
	testb	$1, %dil
	cmovne	%edx, %eax
	ret
	.cfi_endproc
.LFE63:
	.size	mz_model_crc16_bit, .-mz_model_crc16_bit
	.globl	mz_model_map_level
	.type	mz_model_map_level, @function
mz_model_map_level:
.LFB64:
	.cfi_startproc
	leal	1(%rdi,%rdi), %eax
	leal	1(%rsi), %ecx
	movl	$1, %edx
	sall	%cl, %edx
	subl	%edx, %eax
	movl	$10, %ecx
	subl	%esi, %ecx
	sall	%cl, %eax
	ret
	.cfi_endproc
.LFE64:
	.size	mz_model_map_level, .-mz_model_map_level
	.globl	mz_model_trellis_step
	.type	mz_model_trellis_step, @function
mz_model_trellis_step:
.LFB65:
	.cfi_startproc
	movl	%esi, %eax
	movl	(%rdi), %edx
	movl	%edx, %esi
	andl	$1, %esi
	movl	%edx, %ecx
	shrl	%ecx
	xorl	%edx, %ecx
	andl	$1, %ecx
	movl	%edx, %r8d
	shrl	%r8d
	andl	$4, %r8d
	orl	%r8d, %ecx
	leal	0(,%rsi,8), %r8d
	orl	%r8d, %ecx
	shrl	$2, %edx
	xorl	%eax, %edx
	addl	%edx, %edx
	andl	$2, %edx
	orl	%ecx, %edx
	movl	%edx, (%rdi)
	addl	%eax, %eax
	andl	$2, %eax
	orl	%esi, %eax
	ret
	.cfi_endproc
.LFE65:
	.size	mz_model_trellis_step, .-mz_model_trellis_step
	.section	.rodata.str1.8
	.align 8
.LC7:
	.string	"trellis: predecessors do not differ in s2 alone"
	.text
	.type	vit_table_build, @function
vit_table_build:
.LFB70:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$152, %rsp
	.cfi_def_cfa_offset 208
	leaq	16(%rsp), %rdx
	movl	$16, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	$0, %ebx
	leaq	12(%rsp), %r15
	leaq	vit_pred(%rip), %r14
	leaq	vit_input(%rip), %r13
	leaq	vit_subset(%rip), %r12
.L145:
	movl	%ebx, %ebp
	shrl	$2, %ebp
	andl	$1, %ebp
	movl	%ebx, 12(%rsp)
	movl	$0, %esi
	movq	%r15, %rdi
	call	mz_model_trellis_step@PLT
	movl	%eax, %edx
	movl	%ebp, %ebp
	movl	12(%rsp), %eax
	leaq	0(%rbp,%rax,2), %rax
	addl	$1, 16(%rsp,%rax,4)
	movl	%ebx, (%r14,%rax,4)
	movl	$0, 0(%r13,%rax,4)
	movl	%edx, (%r12,%rax,4)
	movl	%ebx, 12(%rsp)
	movl	$1, %esi
	movq	%r15, %rdi
	call	mz_model_trellis_step@PLT
	movl	%eax, %edx
	movl	12(%rsp), %eax
	leaq	0(%rbp,%rax,2), %rax
	addl	$1, 16(%rsp,%rax,4)
	movl	%ebx, (%r14,%rax,4)
	movl	$1, 0(%r13,%rax,4)
	movl	%edx, (%r12,%rax,4)
	addl	$1, %ebx
	cmpl	$16, %ebx
	jne	.L145
	leaq	20(%rsp), %rbp
	movl	$0, %ebx
	leaq	.LC7(%rip), %r12
	jmp	.L148
.L146:
	movl	%ebx, %edx
	movl	$-1, %esi
	movq	%r12, %rdi
	call	model_error
.L147:
	addl	$1, %ebx
	addq	$8, %rbp
	cmpl	$16, %ebx
	je	.L152
.L148:
	cmpl	$1, -4(%rbp)
	jne	.L146
	cmpl	$1, 0(%rbp)
	jne	.L146
	jmp	.L147
.L152:
	movl	$1, vit_table_done(%rip)
	addq	$152, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE70:
	.size	vit_table_build, .-vit_table_build
	.type	vit_clear, @function
vit_clear:
.LFB71:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	cmpl	$0, vit_table_done(%rip)
	je	.L156
.L154:
	movslq	%ebx, %rdx
	imulq	$1640, %rdx, %rdx
	leaq	vit_pairs(%rip), %rax
	addq	%rax, %rdx
	movl	$205, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L156:
	.cfi_restore_state
	call	vit_table_build
	jmp	.L154
	.cfi_endproc
.LFE71:
	.size	vit_clear, .-vit_clear
	.globl	mz_model_train_step
	.type	mz_model_train_step, @function
mz_model_train_step:
.LFB67:
	.cfi_startproc
	cmpl	$1, %edx
	setne	%cl
	movzbl	%cl, %ecx
	movl	(%rdi), %edx
	movl	%edx, %eax
	shrl	$14, %eax
	xorl	%esi, %eax
	leal	10(%rcx,%rcx,2), %ecx
	movl	%edx, %esi
	shrl	%cl, %esi
	xorl	%esi, %eax
	andl	$1, %eax
	addl	%edx, %edx
	orl	%eax, %edx
	andl	$32767, %edx
	movl	%edx, (%rdi)
	ret
	.cfi_endproc
.LFE67:
	.size	mz_model_train_step, .-mz_model_train_step
	.globl	mz_model_scramble_bit
	.type	mz_model_scramble_bit, @function
mz_model_scramble_bit:
.LFB69:
	.cfi_startproc
	movl	%edx, %eax
	movl	(%rdi), %edx
	cmpl	$1, %eax
	movl	$18, %ecx
	movl	$5, %eax
	cmove	%eax, %ecx
	movl	%edx, %eax
	shrl	$22, %eax
	xorl	%esi, %eax
	subl	$1, %ecx
	movl	%edx, %esi
	shrl	%cl, %esi
	xorl	%esi, %eax
	andl	$1, %eax
	addl	%edx, %edx
	orl	%eax, %edx
	andl	$8388607, %edx
	movl	%edx, (%rdi)
	ret
	.cfi_endproc
.LFE69:
	.size	mz_model_scramble_bit, .-mz_model_scramble_bit
	.globl	mz_model_vit_less
	.type	mz_model_vit_less, @function
mz_model_vit_less:
.LFB72:
	.cfi_startproc
	subl	%esi, %edi
	shrl	$16, %edi
	movl	%edi, %eax
	andl	$1, %eax
	ret
	.cfi_endproc
.LFE72:
	.size	mz_model_vit_less, .-mz_model_vit_less
	.globl	mz_model_vit_branch
	.type	mz_model_vit_branch, @function
mz_model_vit_branch:
.LFB73:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%edx, %edi
	movq	%rcx, %r12
	movl	$14, %r13d
	subl	%esi, %r13d
	call	mz_model_map_level@PLT
	movslq	%ebx, %rbx
	cltq
	salq	$4, %rax
	subq	%rax, %rbx
	movl	$17, %esi
	subl	%ebp, %esi
	movl	$4, %edi
	movl	%r13d, %ecx
	salq	%cl, %rdi
	addq	%rbx, %rdi
	call	mz_model_asr64@PLT
	movq	%rax, %r14
	movl	$9, %esi
	subl	%ebp, %esi
	movl	%r13d, %ecx
	salq	%cl, %rax
	salq	$3, %rax
	subq	%rax, %rbx
	movq	%rbx, %rdi
	call	mz_model_asr64@PLT
	testq	%r12, %r12
	je	.L165
	leal	-1(%rbp), %ecx
	movl	$-1, %edx
	sall	%cl, %edx
	notl	%edx
	andl	%r14d, %edx
	movl	%edx, (%r12)
.L165:
	leaq	1(%rax), %rdx
	imulq	%rax, %rdx
	movq	%rdx, %rax
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE73:
	.size	mz_model_vit_branch, .-mz_model_vit_branch
	.globl	mz_model_vit_branch_of
	.type	mz_model_vit_branch_of, @function
mz_model_vit_branch_of:
.LFB74:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	%edi, %r14d
	movl	%esi, %ebx
	movq	%rdx, %r13
	movq	%rcx, %r12
	movq	%r8, %rbp
	cmpl	$0, vit_table_done(%rip)
	je	.L170
.L168:
	andl	$1, %ebx
	andl	$15, %r14d
	leaq	(%rbx,%r14,2), %rax
	leaq	vit_pred(%rip), %rdx
	movl	(%rdx,%rax,4), %edx
	movl	%edx, 0(%r13)
	leaq	vit_input(%rip), %rdx
	movl	(%rdx,%rax,4), %edx
	movl	%edx, (%r12)
	leaq	vit_subset(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	movl	%eax, 0(%rbp)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L170:
	.cfi_restore_state
	call	vit_table_build
	jmp	.L168
	.cfi_endproc
.LFE74:
	.size	mz_model_vit_branch_of, .-mz_model_vit_branch_of
	.globl	mz_model_vit_acs
	.type	mz_model_vit_acs, @function
mz_model_vit_acs:
.LFB76:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %r13
	movq	%rsi, %r14
	movq	%rdx, (%rsp)
	cmpl	$0, vit_table_done(%rip)
	je	.L177
.L172:
	movl	$0, %ebx
	movl	$0, 12(%rsp)
	leaq	vit_pred(%rip), %r15
	jmp	.L174
.L177:
	call	vit_table_build
	jmp	.L172
.L173:
	movq	(%rsp), %rax
	movl	%ebp, (%rax,%rbx,4)
	addq	$1, %rbx
	cmpq	$16, %rbx
	je	.L178
.L174:
	movl	(%r15,%rbx,8), %eax
	leaq	vit_subset(%rip), %rcx
	movl	(%rcx,%rbx,8), %edx
	movl	(%r14,%rdx,4), %ebp
	addl	0(%r13,%rax,4), %ebp
	andl	$131071, %ebp
	leaq	4+vit_pred(%rip), %rax
	movl	(%rax,%rbx,8), %eax
	leaq	4(%rcx), %rsi
	movl	(%rsi,%rbx,8), %edx
	movl	(%r14,%rdx,4), %r12d
	addl	0(%r13,%rax,4), %r12d
	andl	$131071, %r12d
	movl	%ebp, %esi
	movl	%r12d, %edi
	call	mz_model_vit_less@PLT
	testl	%eax, %eax
	je	.L173
	movl	$1, %eax
	movl	%ebx, %ecx
	sall	%cl, %eax
	orl	%eax, 12(%rsp)
	movl	%r12d, %ebp
	jmp	.L173
.L178:
	movl	12(%rsp), %eax
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE76:
	.size	mz_model_vit_acs, .-mz_model_vit_acs
	.globl	mz_model_vit_best_state
	.type	mz_model_vit_best_state, @function
mz_model_vit_best_state:
.LFB77:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %r12
	movl	$1, %ebx
	movl	$0, %ebp
.L181:
	movslq	%ebp, %rax
	movl	(%r12,%rax,4), %esi
	movl	(%r12,%rbx,4), %edi
	call	mz_model_vit_less@PLT
	testl	%eax, %eax
	cmovne	%ebx, %ebp
	addq	$1, %rbx
	cmpq	$16, %rbx
	jne	.L181
	movl	%ebp, %eax
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE77:
	.size	mz_model_vit_best_state, .-mz_model_vit_best_state
	.globl	mz_model_rx_tentative
	.type	mz_model_rx_tentative, @function
mz_model_rx_tentative:
.LFB114:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%esi, %eax
	movl	$15, %esi
	subl	%eax, %esi
	movl	$1, %ebx
	movl	%esi, %ecx
	salq	%cl, %rbx
	movslq	%edi, %rdi
	call	mz_model_asr64@PLT
	imull	%ebx, %eax
	movq	%rbx, %rdx
	shrq	$63, %rdx
	addq	%rbx, %rdx
	sarq	%rdx
	addl	%edx, %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE114:
	.size	mz_model_rx_tentative, .-mz_model_rx_tentative
	.globl	mz_model_rx_detector
	.type	mz_model_rx_detector, @function
mz_model_rx_detector:
.LFB115:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movslq	%edi, %rdi
	movslq	%esi, %rsi
	imulq	%rsi, %rdi
	movslq	%edx, %rdx
	movslq	%ecx, %rcx
	imulq	%rcx, %rdx
	subq	%rdx, %rdi
	addq	$65536, %rdi
	movl	$17, %esi
	call	mz_model_asr64@PLT
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE115:
	.size	mz_model_rx_detector, .-mz_model_rx_detector
	.section	.rodata.str1.8
	.align 8
.LC8:
	.string	"mz_model_init: pair count out of range"
	.text
	.globl	mz_model_init
	.type	mz_model_init, @function
mz_model_init:
.LFB153:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	leal	-1(%rdi), %eax
	cmpl	$3, %eax
	ja	.L201
.L189:
	movl	%edi, active_pairs(%rip)
	movl	$1, initialized(%rip)
	leaq	pairs(%rip), %rdx
	leaq	7488(%rdx), %rsi
	movl	$0, %eax
.L190:
	movl	$234, %ecx
	movq	%rdx, %rdi
	rep stosq
	movl	$32767, 1796(%rdx)
	movl	$8388607, 1800(%rdx)
	movl	$1, 1816(%rdx)
	movl	$65535, 1832(%rdx)
	movl	$-1, 1844(%rdx)
	movl	$-1, 1848(%rdx)
	movq	$-1, 1856(%rdx)
	addq	$1872, %rdx
	cmpq	%rsi, %rdx
	jne	.L190
	leaq	seed_table(%rip), %rsi
	movl	$129, %ecx
	movl	$262144, %edi
.L191:
	movl	%edi, %eax
	cltd
	idivl	%ecx
	leal	1(%rax), %edx
	movl	%edx, %eax
	shrl	$31, %eax
	addl	%edx, %eax
	sarl	%eax
	movl	%eax, (%rsi)
	addl	$2, %ecx
	addq	$4, %rsi
	cmpl	$257, %ecx
	jne	.L191
	leaq	echo_configs(%rip), %rbx
	movl	$0, %ebp
.L192:
	movl	$8, (%rbx)
	movl	$16, 4(%rbx)
	movl	$683, 8(%rbx)
	movl	$43690, 12(%rbx)
	movl	$21845, 16(%rbx)
	movl	$10923, 20(%rbx)
	movl	$5461, 24(%rbx)
	movl	$4096, 28(%rbx)
	movl	$4096, 32(%rbx)
	movl	$8192, 36(%rbx)
	movl	$0, 40(%rbx)
	movl	$8192, 44(%rbx)
	movl	$16, 48(%rbx)
	movl	$16, 52(%rbx)
	movl	$0, 56(%rbx)
	movl	%ebp, %edi
	call	echo_pair_clear
	addl	$1, %ebp
	addq	$60, %rbx
	cmpl	$4, %ebp
	jne	.L192
	movl	$0, %edi
	call	vit_clear
	movl	$1, %edi
	call	vit_clear
	movl	$2, %edi
	call	vit_clear
	movl	$3, %edi
	call	vit_clear
	leaq	seq_configs(%rip), %rax
	leaq	seqs(%rip), %rdx
	leaq	320(%rax), %rcx
	pxor	%xmm0, %xmm0
.L193:
	movaps	%xmm0, (%rax)
	movaps	%xmm0, 16(%rax)
	movaps	%xmm0, 32(%rax)
	movl	$10, 4(%rax)
	movl	$6, 8(%rax)
	movl	$4096, 12(%rax)
	movl	$2048, 16(%rax)
	movl	$16384, 28(%rax)
	movl	$16384, 32(%rax)
	movl	$32768, 36(%rax)
	movl	$32768, 40(%rax)
	movl	$1024, 48(%rax)
	movl	$65536, 52(%rax)
	movl	$524288, 56(%rax)
	movl	$65536, 60(%rax)
	movl	$31623, 64(%rax)
	movl	$262144, 68(%rax)
	movl	$102400, 72(%rax)
	movl	$256, 76(%rax)
	movups	%xmm0, (%rdx)
	movups	%xmm0, 16(%rdx)
	movups	%xmm0, 32(%rdx)
	movups	%xmm0, 48(%rdx)
	movl	$0, 64(%rdx)
	movl	$0, (%rdx)
	addq	$80, %rax
	addq	$68, %rdx
	cmpq	%rcx, %rax
	jne	.L193
	leaq	rxd_configs(%rip), %rbx
	movl	$0, %ebp
.L194:
	movl	$10, (%rbx)
	movl	$262144, 4(%rbx)
	movl	$10, 8(%rbx)
	movl	$10, 12(%rbx)
	movl	$12, 16(%rbx)
	movl	$4, 20(%rbx)
	movl	$1, 24(%rbx)
	movl	%ebp, %edi
	call	rxd_clear
	addl	$1, %ebp
	addq	$28, %rbx
	cmpl	$4, %ebp
	jne	.L194
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L201:
	.cfi_restore_state
	movl	%edi, %edx
	movl	$-1, %esi
	leaq	.LC8(%rip), %rdi
	call	model_error
	movl	$4, %edi
	jmp	.L189
	.cfi_endproc
.LFE153:
	.size	mz_model_init, .-mz_model_init
	.type	pair_get, @function
pair_get:
.LFB12:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movq	%rsi, %rbp
	cmpl	$0, initialized(%rip)
	je	.L208
.L203:
	testl	%ebx, %ebx
	js	.L204
	cmpl	%ebx, active_pairs(%rip)
	jle	.L204
	movslq	%ebx, %rax
	imulq	$1872, %rax, %rax
	leaq	pairs(%rip), %rdx
	addq	%rdx, %rax
.L202:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L208:
	.cfi_restore_state
	movl	$4, %edi
	call	mz_model_init@PLT
	jmp	.L203
.L204:
	movl	%ebx, %edx
	movl	%ebx, %esi
	movq	%rbp, %rdi
	call	model_error
	movl	$0, %eax
	jmp	.L202
	.cfi_endproc
.LFE12:
	.size	pair_get, .-pair_get
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC9:
	.string	"mz_model_rx_symbol: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC10:
	.string	"mz_model_rx_symbol: state not 0 to 8"
	.align 8
.LC11:
	.string	"mz_model_rx_symbol: sample not 16 bits"
	.align 8
.LC12:
	.string	"mz_model_rx_symbol: slicer error not 16 bits"
	.align 8
.LC13:
	.string	"mz_model_rx_symbol: x(n) not formed once before this call"
	.text
	.globl	mz_model_rx_symbol
	.type	mz_model_rx_symbol, @function
mz_model_rx_symbol:
.LFB33:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$120, %rsp
	.cfi_def_cfa_offset 176
	movl	%edi, %r15d
	movl	%esi, %ebp
	movl	%esi, 8(%rsp)
	movl	%edx, %ebx
	movl	%ecx, 16(%rsp)
	movl	%r8d, 56(%rsp)
	movl	%r9d, 32(%rsp)
	leaq	.LC9(%rip), %rsi
	call	pair_get
	movq	%rax, %r12
	movq	232(%rsp), %rax
	movl	$0, (%rax)
	movq	224(%rsp), %rax
	movl	$0, (%rax)
	movq	216(%rsp), %rax
	movl	$0, (%rax)
	movq	208(%rsp), %rax
	movl	$0, (%rax)
	movq	200(%rsp), %rax
	movl	$0, (%rax)
	movq	192(%rsp), %rax
	movl	$0, (%rax)
	movq	264(%rsp), %rax
	movl	$0, (%rax)
	movq	256(%rsp), %rax
	movl	$0, (%rax)
	movq	248(%rsp), %rax
	movl	$0, (%rax)
	movq	240(%rsp), %rax
	movl	$0, (%rax)
	movq	296(%rsp), %rax
	movl	$0, (%rax)
	movq	288(%rsp), %rax
	movl	$0, (%rax)
	movq	280(%rsp), %rax
	movl	$0, (%rax)
	movq	272(%rsp), %rax
	movl	$0, (%rax)
	testq	%r12, %r12
	je	.L209
	movslq	%r15d, %rdx
	imulq	$15696, %rdx, %r14
	leaq	echoes(%rip), %rax
	addq	%r14, %rax
	movq	%rax, (%rsp)
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	leaq	echo_configs(%rip), %rdx
	leaq	(%rdx,%rax,4), %rax
	movq	%rax, 48(%rsp)
	cmpl	$8, %ebp
	ja	.L238
.L211:
	leal	32768(%rbx), %eax
	cmpl	$65535, %eax
	ja	.L229
	movl	16(%rsp), %edx
	leal	32768(%rdx), %eax
	cmpl	$65535, %eax
	jbe	.L213
	jmp	.L212
.L238:
	movl	8(%rsp), %edx
	movl	%r15d, %esi
	leaq	.LC10(%rip), %rdi
	call	model_error
	movl	$0, 8(%rsp)
	jmp	.L211
.L229:
	movl	%ebx, %edx
.L212:
	movl	%r15d, %esi
	leaq	.LC11(%rip), %rdi
	call	model_error
	movslq	%ebx, %rbx
	movq	$-32768, %rax
	cmpq	%rax, %rbx
	cmovl	%rax, %rbx
	movl	$32767, %eax
	cmpq	%rax, %rbx
	cmovg	%rax, %rbx
	movslq	16(%rsp), %rax
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 16(%rsp)
.L213:
	movl	32(%rsp), %eax
	addl	$32768, %eax
	cmpl	$65535, %eax
	ja	.L239
.L214:
	movl	1868(%r12), %edx
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rcx
	movl	15624(%rcx,%rax), %eax
	leal	1(%rax), %ecx
	cmpl	%ecx, %edx
	jne	.L240
.L215:
	movl	1868(%r12), %edx
	leaq	echoes(%rip), %rax
	movslq	%r15d, %rbp
	imulq	$15696, %rbp, %rbp
	addq	%rax, %rbp
	movl	%edx, 15624(%rbp)
	movl	1540(%r12), %r13d
	movl	%r13d, 24(%rsp)
	movl	1840(%r12), %esi
	movl	%esi, 28(%rsp)
	leaq	15488(%rax,%r14), %rsi
	leaq	15492(%rax,%r14), %rdi
	movl	$60, %edx
	call	memmove@PLT
	movl	%r13d, 15488(%rbp)
	movl	56(%rsp), %ecx
	movl	%ebx, %edx
	movq	48(%rsp), %rsi
	movq	(%rsp), %rdi
	call	front_end
	movl	%eax, 84(%rsp)
	cltq
	movslq	15576(%rbp), %rdx
	subq	%rdx, %rax
	movq	$-524288, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$524287, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 40(%rsp)
	cmpl	$1, 15596(%rbp)
	je	.L241
.L216:
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rdx
	movl	15596(%rdx,%rax), %ebp
	movl	%ebp, 12(%rsp)
	testl	%ebp, %ebp
	je	.L217
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	movl	$0, 12(%rsp)
	cmpq	$384, 15600(%rdx,%rax)
	je	.L242
.L217:
	movl	$0, 72(%rsp)
	cmpl	$2, 8(%rsp)
	je	.L243
.L218:
	leaq	echoes(%rip), %rax
	leaq	15588(%rax,%r14), %r13
	movslq	%r15d, %r12
	imulq	$15696, %r12, %rbx
	addq	%rax, %rbx
	movl	15560(%rbx), %esi
	movl	%esi, 76(%rsp)
	movl	15552(%rbx), %r8d
	movq	%r12, %rcx
	salq	$4, %rcx
	movq	%rcx, 88(%rsp)
	movq	%rcx, %rdx
	subq	%r12, %rdx
	leaq	echo_configs(%rip), %rsi
	movl	52(%rsi,%rdx,4), %edi
	leaq	15672(%rax,%r14), %rax
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%rax)
	movq	$0, 16(%rax)
	movl	$0, 100(%rsp)
	movl	$0, 96(%rsp)
	subq	$8, %rsp
	.cfi_def_cfa_offset 184
	leaq	104(%rsp), %rcx
	movq	%rcx, 72(%rsp)
	pushq	%rcx
	.cfi_def_cfa_offset 192
	leaq	116(%rsp), %r14
	pushq	%r14
	.cfi_def_cfa_offset 200
	leaq	128(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 208
	movl	0(%r13), %eax
	pushq	%rax
	.cfi_def_cfa_offset 216
	pushq	%rbp
	.cfi_def_cfa_offset 224
	movl	60(%rsp), %r9d
	movl	72(%rsp), %ecx
	movl	$0, %edx
	movl	%edi, 128(%rsp)
	movl	%edi, %esi
	movq	48(%rsp), %rdi
	call	echo_half
	movl	%eax, 108(%rsp)
	addq	$40, %rsp
	.cfi_def_cfa_offset 184
	pushq	72(%rsp)
	.cfi_def_cfa_offset 192
	pushq	%r14
	.cfi_def_cfa_offset 200
	leaq	132(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 208
	movl	4(%r13), %eax
	pushq	%rax
	.cfi_def_cfa_offset 216
	pushq	%rbp
	.cfi_def_cfa_offset 224
	movl	60(%rsp), %ebp
	movl	%ebp, %r9d
	movl	124(%rsp), %r8d
	movl	72(%rsp), %ecx
	movl	$1, %edx
	movl	128(%rsp), %esi
	movq	48(%rsp), %rdi
	call	echo_half
	movl	%eax, 112(%rsp)
	movl	152(%rsp), %eax
	movl	%eax, %r14d
	addl	15628(%rbx), %r14d
	movl	156(%rsp), %edx
	movl	%edx, 15628(%rbx)
	addl	%edx, %eax
	movl	%eax, 15632(%rbx)
	movq	136(%rsp), %rax
	subq	%r12, %rax
	leaq	echo_configs(%rip), %rsi
	movl	52(%rsi,%rax,4), %eax
	leal	(%rax,%rax,2), %eax
	sall	$4, %eax
	movl	%eax, 124(%rsp)
	addq	$48, %rsp
	.cfi_def_cfa_offset 176
	testl	%ebp, %ebp
	je	.L219
	cmpl	$0, 72(%rsp)
	jne	.L219
	leaq	echoes(%rip), %rdx
	imulq	$15696, %r12, %rax
	addq	$1, 15616(%rdx,%rax)
.L219:
	movl	56(%rsp), %ecx
	movl	16(%rsp), %edx
	movq	48(%rsp), %rsi
	movq	(%rsp), %rdi
	call	front_end
	movl	%eax, 16(%rsp)
	movslq	%eax, %rbx
	movslq	60(%rsp), %rax
	subq	%rax, %rbx
	movq	$-524288, %rax
	cmpq	%rax, %rbx
	cmovl	%rax, %rbx
	movl	$524287, %eax
	cmpq	%rax, %rbx
	cmovg	%rax, %rbx
	cmpl	$0, 28(%rsp)
	je	.L220
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rdx
	movl	15600(%rdx,%rax), %eax
	movl	$383, %edx
	cmpl	%edx, %eax
	cmovg	%edx, %eax
	addl	$1, %eax
	movl	%eax, 28(%rsp)
.L220:
	movslq	%r15d, %r13
	imulq	$15696, %r13, %rax
	leaq	echoes(%rip), %rbp
	addq	%rax, %rbp
	movl	28(%rsp), %eax
	movl	%eax, 15600(%rbp)
	movq	%r13, %r12
	salq	$4, %r12
	movq	%r12, %rax
	subq	%r13, %rax
	leaq	echo_configs(%rip), %rdi
	movl	(%rdi,%rax,4), %edx
	movl	15580(%rbp), %edi
	movl	24(%rsp), %esi
	call	mz_model_nlms_power@PLT
	movl	%eax, 15580(%rbp)
	shrl	$8, %eax
	subq	%r13, %r12
	leaq	echo_configs(%rip), %rdi
	addl	4(%rdi,%r12,4), %eax
	movl	%eax, %esi
	cmpl	$2, 8(%rsp)
	je	.L244
	movslq	%r15d, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	leaq	echo_configs(%rip), %rdx
	movl	8(%rdx,%rax,4), %edi
	movl	$0, %ebp
.L223:
	movq	192(%rsp), %rax
	movl	60(%rsp), %ecx
	movl	%ecx, (%rax)
	movq	200(%rsp), %rax
	movl	64(%rsp), %ecx
	movl	%ecx, (%rax)
	movq	208(%rsp), %rax
	movl	%ebx, (%rax)
	movq	216(%rsp), %rax
	movl	40(%rsp), %ecx
	movl	%ecx, (%rax)
	movq	224(%rsp), %rax
	movl	16(%rsp), %ecx
	movl	%ecx, (%rax)
	movq	232(%rsp), %rax
	movl	84(%rsp), %ecx
	movl	%ecx, (%rax)
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rdx
	movl	15596(%rdx,%rax), %eax
	testl	%eax, %eax
	je	.L224
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	movl	15588(%rdx,%rax), %eax
.L224:
	movq	240(%rsp), %rcx
	movl	%eax, (%rcx)
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rdx
	movl	15596(%rdx,%rax), %eax
	testl	%eax, %eax
	je	.L225
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	movl	15592(%rdx,%rax), %eax
.L225:
	movq	248(%rsp), %rcx
	movl	%eax, (%rcx)
	movq	272(%rsp), %rax
	movl	76(%rsp), %r10d
	movl	%r10d, (%rax)
	movl	100(%rsp), %r8d
	movq	280(%rsp), %rax
	movl	%r8d, (%rax)
	movq	288(%rsp), %rax
	movl	%r14d, (%rax)
	movl	96(%rsp), %eax
	movq	296(%rsp), %rcx
	movl	%eax, (%rcx)
	movslq	%r15d, %rdx
	imulq	$15696, %rdx, %rdx
	leaq	echoes(%rip), %r12
	addq	%rdx, %r12
	movl	15600(%r12), %edx
	sall	$16, %edx
	orl	15612(%r12), %edx
	cmpl	$2, 15596(%r12)
	sete	%cl
	movzbl	%cl, %ecx
	sall	$2, %ecx
	orl	%ecx, %edx
	movl	12(%rsp), %ecx
	sall	$3, %ecx
	orl	%ecx, %edx
	movl	%edx, 15652(%r12)
	addl	%r10d, 15656(%r12)
	addl	%r8d, 15660(%r12)
	addl	%r14d, 15664(%r12)
	addl	%eax, 15668(%r12)
	call	mz_model_nlms_gain@PLT
	movl	%eax, %edi
	movl	%eax, 15584(%r12)
	movl	8(%rsp), %eax
	cmpl	$2, %eax
	je	.L226
	subl	$4, %eax
	cmpl	$3, %eax
	setbe	%dl
	movzbl	%dl, %edx
	addl	%edx, %edx
	movl	$0, 15588(%r12)
	movl	$0, 15592(%r12)
.L227:
	movslq	%r15d, %rcx
	imulq	$15696, %rcx, %rsi
	leaq	echoes(%rip), %rax
	addq	%rsi, %rax
	movl	15584(%rax), %esi
	movq	256(%rsp), %rdi
	movl	%esi, (%rdi)
	movl	15580(%rax), %esi
	movq	264(%rsp), %rdi
	movl	%esi, (%rdi)
	movq	200(%rsp), %rsi
	movl	(%rsi), %esi
	movl	%esi, 15576(%rax)
	movl	%edx, 15596(%rax)
	cmpl	$0, 176(%rsp)
	setne	%dl
	movzbl	%dl, %edx
	movl	%edx, 15604(%rax)
	movl	8(%rsp), %esi
	movl	%esi, 15608(%rax)
	movl	%ebp, 15612(%rax)
	movl	%ebx, 15636(%rax)
	movl	40(%rsp), %ebx
	movl	%ebx, 15640(%rax)
	movq	%rcx, %rax
	salq	$4, %rax
	subq	%rcx, %rax
	leaq	echo_configs(%rip), %rdx
	cmpl	$0, 56(%rdx,%rax,4)
	je	.L245
.L209:
	addq	$120, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L239:
	.cfi_restore_state
	movl	32(%rsp), %ebp
	movl	%ebp, %edx
	movl	%r15d, %esi
	leaq	.LC12(%rip), %rdi
	call	model_error
	movl	%ebp, %eax
	cltq
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 32(%rsp)
	jmp	.L214
.L240:
	subl	%eax, %edx
	movl	%r15d, %esi
	leaq	.LC13(%rip), %rdi
	call	model_error
	jmp	.L215
.L241:
	movl	15584(%rbp), %edi
	movl	40(%rsp), %esi
	call	mz_model_ec_delta@PLT
	movl	%eax, 15592(%rbp)
	jmp	.L216
.L242:
	movslq	%r15d, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	movl	184(%rsp), %edx
	leaq	echo_configs(%rip), %rcx
	orl	40(%rcx,%rax,4), %edx
	sete	%al
	movzbl	%al, %eax
	movl	%eax, 12(%rsp)
	jmp	.L217
.L243:
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rdx
	cmpl	$2, 15608(%rdx,%rax)
	je	.L218
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	movq	$0, 15616(%rdx,%rax)
	movl	$1, 72(%rsp)
	jmp	.L218
.L244:
	imulq	$15696, %r13, %rax
	leaq	echoes(%rip), %rcx
	movq	15616(%rcx,%rax), %rcx
	movslq	28(%rdi,%r12,4), %rdx
	cmpq	%rdx, %rcx
	jl	.L234
	leaq	echo_configs(%rip), %rdi
	movslq	32(%rdi,%r12,4), %rax
	addq	%rdx, %rax
	cmpq	%rax, %rcx
	jl	.L235
	leaq	echo_configs(%rip), %rdi
	movslq	36(%rdi,%r12,4), %rdx
	addq	%rdx, %rax
	cmpq	%rax, %rcx
	movl	$3, %ebp
	cmovl	8(%rsp), %ebp
.L222:
	movslq	%ebp, %rdx
	movslq	%r15d, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	subq	%rcx, %rax
	addq	%rdx, %rax
	leaq	echo_configs(%rip), %rdx
	movl	12(%rdx,%rax,4), %edi
	jmp	.L223
.L234:
	movl	$0, %ebp
	jmp	.L222
.L235:
	movl	$1, %ebp
	jmp	.L222
.L226:
	movslq	%r15d, %rax
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %r12
	addq	%rax, %r12
	movl	$0, 15588(%r12)
	movl	$0, 15592(%r12)
	movl	%ebx, %esi
	call	mz_model_ec_delta@PLT
	movl	%eax, 15588(%r12)
	movl	$1, %edx
	jmp	.L227
.L245:
	movl	32(%rsp), %esi
	movq	(%rsp), %rdi
	call	echo_decision
	jmp	.L209
	.cfi_endproc
.LFE33:
	.size	mz_model_rx_symbol, .-mz_model_rx_symbol
	.type	config_get, @function
config_get:
.LFB35:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	pair_get
	testq	%rax, %rax
	je	.L246
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	subq	%rbx, %rax
	leaq	echo_configs(%rip), %rdx
	leaq	(%rdx,%rax,4), %rax
.L246:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE35:
	.size	config_get, .-config_get
	.section	.rodata.str1.8
	.align 8
.LC14:
	.string	"mz_model_ec_set_leak: bad pair"
	.align 8
.LC15:
	.string	"mz_model_ec_set_leak: shift not 6 to 8"
	.text
	.globl	mz_model_ec_set_leak
	.type	mz_model_ec_set_leak, @function
mz_model_ec_set_leak:
.LFB37:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC14(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L249
	movq	%rax, %rbp
	movl	$8, %r8d
	movl	$6, %ecx
	movl	%r12d, %edx
	leaq	.LC15(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L249
	movl	%r12d, 0(%rbp)
.L249:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE37:
	.size	mz_model_ec_set_leak, .-mz_model_ec_set_leak
	.section	.rodata.str1.1
.LC16:
	.string	"mz_model_ec_set_eps: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC17:
	.string	"mz_model_ec_set_eps: eps not 1 to 65535"
	.text
	.globl	mz_model_ec_set_eps
	.type	mz_model_ec_set_eps, @function
mz_model_ec_set_eps:
.LFB38:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC16(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L252
	movq	%rax, %rbp
	movl	$65535, %r8d
	movl	$1, %ecx
	movl	%r12d, %edx
	leaq	.LC17(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L252
	movl	%r12d, 4(%rbp)
.L252:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE38:
	.size	mz_model_ec_set_eps, .-mz_model_ec_set_eps
	.section	.rodata.str1.8
	.align 8
.LC18:
	.string	"mz_model_ec_set_mu_track: bad pair"
	.align 8
.LC19:
	.string	"mz_model_ec_set_mu_track: mu not 16 bits"
	.text
	.globl	mz_model_ec_set_mu_track
	.type	mz_model_ec_set_mu_track, @function
mz_model_ec_set_mu_track:
.LFB39:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC18(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L255
	movq	%rax, %rbp
	movl	$65535, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC19(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L255
	movl	%r12d, 8(%rbp)
.L255:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE39:
	.size	mz_model_ec_set_mu_track, .-mz_model_ec_set_mu_track
	.section	.rodata.str1.8
	.align 8
.LC20:
	.string	"mz_model_ec_set_mu_gear: bad pair"
	.align 8
.LC21:
	.string	"mz_model_ec_set_mu_gear: gear not 0 to 3"
	.align 8
.LC22:
	.string	"mz_model_ec_set_mu_gear: mu not 16 bits"
	.text
	.globl	mz_model_ec_set_mu_gear
	.type	mz_model_ec_set_mu_gear, @function
mz_model_ec_set_mu_gear:
.LFB40:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %r12d
	movl	%edx, %r13d
	leaq	.LC20(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L258
	movq	%rax, %rbp
	movl	$3, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC21(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L261
.L258:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L261:
	.cfi_restore_state
	movl	$65535, %r8d
	movl	$0, %ecx
	movl	%r13d, %edx
	leaq	.LC22(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L258
	movslq	%r12d, %rax
	movl	%r13d, 12(%rbp,%rax,4)
	jmp	.L258
	.cfi_endproc
.LFE40:
	.size	mz_model_ec_set_mu_gear, .-mz_model_ec_set_mu_gear
	.section	.rodata.str1.8
	.align 8
.LC23:
	.string	"mz_model_ec_set_gear_len: bad pair"
	.align 8
.LC24:
	.string	"mz_model_ec_set_gear_len: gear not 0 to 2"
	.align 8
.LC25:
	.string	"mz_model_ec_set_gear_len: length not 20 bits"
	.text
	.globl	mz_model_ec_set_gear_len
	.type	mz_model_ec_set_gear_len, @function
mz_model_ec_set_gear_len:
.LFB41:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %r12d
	movl	%edx, %r13d
	leaq	.LC23(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L262
	movq	%rax, %rbp
	movl	$2, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC24(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L265
.L262:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L265:
	.cfi_restore_state
	movl	$1048575, %r8d
	movl	$0, %ecx
	movl	%r13d, %edx
	leaq	.LC25(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L262
	movslq	%r12d, %rax
	movl	%r13d, 28(%rbp,%rax,4)
	jmp	.L262
	.cfi_endproc
.LFE41:
	.size	mz_model_ec_set_gear_len, .-mz_model_ec_set_gear_len
	.section	.rodata.str1.8
	.align 8
.LC26:
	.string	"mz_model_ec_set_freeze: bad pair"
	.align 8
.LC27:
	.string	"mz_model_ec_set_freeze: not 0 or 1"
	.text
	.globl	mz_model_ec_set_freeze
	.type	mz_model_ec_set_freeze, @function
mz_model_ec_set_freeze:
.LFB42:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC26(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L266
	movq	%rax, %rbp
	movl	$1, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC27(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L266
	movl	%r12d, 40(%rbp)
.L266:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE42:
	.size	mz_model_ec_set_freeze, .-mz_model_ec_set_freeze
	.section	.rodata.str1.8
	.align 8
.LC28:
	.string	"mz_model_rx_set_gain: bad pair"
	.align 8
.LC29:
	.string	"mz_model_rx_set_gain: gain not 16 bits"
	.text
	.globl	mz_model_rx_set_gain
	.type	mz_model_rx_set_gain, @function
mz_model_rx_set_gain:
.LFB43:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC28(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L269
	movq	%rax, %rbp
	movl	$65535, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC29(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L269
	movl	%r12d, 44(%rbp)
.L269:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE43:
	.size	mz_model_rx_set_gain, .-mz_model_rx_set_gain
	.section	.rodata.str1.8
	.align 8
.LC30:
	.string	"mz_model_rx_set_dc_shift: bad pair"
	.align 8
.LC31:
	.string	"mz_model_rx_set_dc_shift: shift not 8 to 24"
	.text
	.globl	mz_model_rx_set_dc_shift
	.type	mz_model_rx_set_dc_shift, @function
mz_model_rx_set_dc_shift:
.LFB44:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC30(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L272
	movq	%rax, %rbp
	movl	$24, %r8d
	movl	$8, %ecx
	movl	%r12d, %edx
	leaq	.LC31(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L272
	movl	%r12d, 48(%rbp)
.L272:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE44:
	.size	mz_model_rx_set_dc_shift, .-mz_model_rx_set_dc_shift
	.section	.rodata.str1.8
	.align 8
.LC32:
	.string	"mz_model_ec_unit_config: bad pair"
	.align 8
.LC33:
	.string	"mz_model_ec_unit_config: lanes not 1 to 16"
	.text
	.globl	mz_model_ec_unit_config
	.type	mz_model_ec_unit_config, @function
mz_model_ec_unit_config:
.LFB55:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	leaq	.LC32(%rip), %rsi
	call	config_get
	testq	%rax, %rax
	je	.L275
	movq	%rax, %rbp
	movl	$16, %r8d
	movl	$1, %ecx
	movl	%r12d, %edx
	leaq	.LC33(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L278
.L275:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L278:
	.cfi_restore_state
	movl	%r12d, 52(%rbp)
	movl	%ebx, %edi
	call	echo_pair_clear
	jmp	.L275
	.cfi_endproc
.LFE55:
	.size	mz_model_ec_unit_config, .-mz_model_ec_unit_config
	.type	echo_get, @function
echo_get:
.LFB34:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	pair_get
	testq	%rax, %rax
	je	.L279
	movslq	%ebx, %rbx
	imulq	$15696, %rbx, %rbx
	leaq	echoes(%rip), %rax
	addq	%rbx, %rax
.L279:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE34:
	.size	echo_get, .-echo_get
	.section	.rodata.str1.1
.LC34:
	.string	"mz_model_ec_set_ffe: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC35:
	.string	"mz_model_ec_set_ffe: tap not 0 to 31"
	.align 8
.LC36:
	.string	"mz_model_ec_set_ffe: value not 24 bits"
	.text
	.globl	mz_model_ec_set_ffe
	.type	mz_model_ec_set_ffe, @function
mz_model_ec_set_ffe:
.LFB45:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %r12d
	movl	%edx, %r13d
	leaq	.LC34(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L282
	movq	%rax, %rbp
	movl	$31, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC35(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L285
.L282:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L285:
	.cfi_restore_state
	movl	$8388607, %r8d
	movl	$-8388608, %ecx
	movl	%r13d, %edx
	leaq	.LC36(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L282
	movslq	%r12d, %rax
	movl	%r13d, 15360(%rbp,%rax,4)
	jmp	.L282
	.cfi_endproc
.LFE45:
	.size	mz_model_ec_set_ffe, .-mz_model_ec_set_ffe
	.section	.rodata.str1.1
.LC37:
	.string	"mz_model_ec_read: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC38:
	.string	"mz_model_ec_read: phase or tap out of range"
	.text
	.globl	mz_model_ec_read
	.type	mz_model_ec_read, @function
mz_model_ec_read:
.LFB47:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %r12d
	movl	%esi, %ebx
	movl	%edx, %ebp
	leaq	.LC37(%rip), %rsi
	call	echo_get
	movq	%rax, %r13
	movl	$0, %eax
	testq	%r13, %r13
	je	.L286
	movl	%ebp, %ecx
	movl	%ebx, %edx
	leaq	.LC38(%rip), %rsi
	movl	%r12d, %edi
	call	tap_checked
	testl	%eax, %eax
	je	.L286
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	leaq	(%rbx,%rbx,2), %rax
	salq	$7, %rax
	addq	%rbp, %rax
	movl	0(%r13,%rax,4), %eax
.L286:
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE47:
	.size	mz_model_ec_read, .-mz_model_ec_read
	.section	.rodata.str1.1
.LC39:
	.string	"mz_model_ec_write: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC40:
	.string	"mz_model_ec_write: phase or tap out of range"
	.text
	.globl	mz_model_ec_write
	.type	mz_model_ec_write, @function
mz_model_ec_write:
.LFB48:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	%edi, %r14d
	movl	%esi, %ebx
	movl	%edx, %ebp
	movl	%ecx, %r12d
	leaq	.LC39(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L290
	movq	%rax, %r13
	movl	%ebp, %ecx
	movl	%ebx, %edx
	leaq	.LC40(%rip), %rsi
	movl	%r14d, %edi
	call	tap_checked
	testl	%eax, %eax
	je	.L290
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	leaq	(%rbx,%rbx), %rax
	leaq	(%rax,%rbx), %rdx
	salq	$7, %rdx
	leaq	2304(%rbp,%rdx), %rdx
	movl	$1, 0(%r13,%rdx,4)
	addq	%rbx, %rax
	salq	$7, %rax
	leaq	3072(%rbp,%rax), %rax
	sall	$6, %r12d
	sarl	$6, %r12d
	movl	%r12d, 0(%r13,%rax,4)
.L290:
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE48:
	.size	mz_model_ec_write, .-mz_model_ec_write
	.section	.rodata.str1.8
	.align 8
.LC41:
	.string	"mz_model_ec_ram_word: bad pair"
	.align 8
.LC42:
	.string	"mz_model_ec_ram_word: macro or row out of range"
	.text
	.globl	mz_model_ec_ram_word
	.type	mz_model_ec_ram_word, @function
mz_model_ec_ram_word:
.LFB50:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$112, %rsp
	.cfi_def_cfa_offset 160
	movl	%edi, %ebp
	movl	%esi, %r13d
	movl	%edx, %ebx
	leaq	.LC41(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L299
	movq	%rax, %r8
	movslq	%ebp, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	leaq	echo_configs(%rip), %rdx
	movl	52(%rdx,%rax,4), %esi
	imull	$54, %esi, %edx
	leal	62(%rdx), %eax
	addl	$31, %edx
	cmovns	%edx, %eax
	sarl	$5, %eax
	cmpl	%r13d, %eax
	jle	.L295
	testl	%r13d, %r13d
	js	.L295
	cmpl	$47, %ebx
	jbe	.L296
	movl	%ebx, %r13d
.L295:
	movl	%r13d, %edx
	movl	%ebp, %esi
	leaq	.LC42(%rip), %rdi
	call	model_error
	movl	$0, %eax
.L293:
	addq	$112, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L296:
	.cfi_restore_state
	movq	%rsp, %rdx
	movl	$13, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	$0, (%rdi)
	movslq	%ebx, %rax
	imulq	$715827883, %rax, %rax
	sarq	$34, %rax
	movl	%ebx, %ecx
	sarl	$31, %ecx
	subl	%ecx, %eax
	movl	%eax, %edx
	testl	%esi, %esi
	jle	.L297
	movslq	%ebx, %rax
	imulq	$715827883, %rax, %rax
	sarq	$34, %rax
	movl	%ebx, %ecx
	sarl	$31, %ecx
	subl	%ecx, %eax
	leal	(%rax,%rax,2), %eax
	sall	$3, %eax
	subl	%eax, %ebx
	imull	%esi, %ebx
	movslq	%ebx, %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$7, %rdx
	addq	%rdx, %rax
	leaq	(%r8,%rax,4), %rbp
	imull	$54, %esi, %r14d
	movl	$0, %ebx
	movq	%rsp, %r12
.L298:
	movl	0(%rbp), %ecx
	movl	$26, %edx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	row_put
	movl	3072(%rbp), %ecx
	leal	26(%rbx), %esi
	movl	$12, %edx
	movq	%r12, %rdi
	call	row_put
	movl	6144(%rbp), %ecx
	leal	38(%rbx), %esi
	movl	$16, %edx
	movq	%r12, %rdi
	call	row_put
	addq	$4, %rbp
	addl	$54, %ebx
	cmpl	%r14d, %ebx
	jne	.L298
.L297:
	movslq	%r13d, %r13
	movl	(%rsp,%r13,4), %eax
	jmp	.L293
.L299:
	movl	$0, %eax
	jmp	.L293
	.cfi_endproc
.LFE50:
	.size	mz_model_ec_ram_word, .-mz_model_ec_ram_word
	.section	.rodata.str1.1
.LC43:
	.string	"mz_model_ec_xf: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC44:
	.string	"mz_model_ec_xf: phase not 0 or 1"
	.text
	.globl	mz_model_ec_xf
	.type	mz_model_ec_xf, @function
mz_model_ec_xf:
.LFB51:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebp
	movl	%esi, %ebx
	leaq	.LC43(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L305
	cmpl	$1, %ebx
	ja	.L307
	movslq	%ebx, %rbx
	movl	15644(%rax,%rbx,4), %eax
.L302:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L307:
	.cfi_restore_state
	movl	%ebx, %edx
	movl	%ebp, %esi
	leaq	.LC44(%rip), %rdi
	call	model_error
	movl	$0, %eax
	jmp	.L302
.L305:
	movl	$0, %eax
	jmp	.L302
	.cfi_endproc
.LFE51:
	.size	mz_model_ec_xf, .-mz_model_ec_xf
	.section	.rodata.str1.1
.LC45:
	.string	"mz_model_ec_status: bad pair"
	.text
	.globl	mz_model_ec_status
	.type	mz_model_ec_status, @function
mz_model_ec_status:
.LFB52:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	.LC45(%rip), %rsi
	call	echo_get
	movl	$0, %edx
	testq	%rax, %rax
	je	.L308
	movl	15652(%rax), %edx
.L308:
	movl	%edx, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE52:
	.size	mz_model_ec_status, .-mz_model_ec_status
	.section	.rodata.str1.1
.LC46:
	.string	"mz_model_ec_totals: bad pair"
	.text
	.globl	mz_model_ec_totals
	.type	mz_model_ec_totals, @function
mz_model_ec_totals:
.LFB53:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rsi, %r12
	movq	%rdx, %rbp
	movq	%rcx, %rbx
	movq	%r8, %r13
	leaq	.LC46(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L313
	movl	15656(%rax), %edx
	movl	%edx, (%r12)
	movl	15660(%rax), %edx
	movl	%edx, 0(%rbp)
	movl	15664(%rax), %edx
	movl	%edx, (%rbx)
	movl	15668(%rax), %eax
.L314:
	movl	%eax, 0(%r13)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L313:
	.cfi_restore_state
	movl	$0, (%r12)
	movl	$0, 0(%rbp)
	movl	$0, (%rbx)
	movl	$0, %eax
	jmp	.L314
	.cfi_endproc
.LFE53:
	.size	mz_model_ec_totals, .-mz_model_ec_totals
	.section	.rodata.str1.8
	.align 8
.LC47:
	.string	"mz_model_ec_clear_counters: bad pair"
	.text
	.globl	mz_model_ec_clear_counters
	.type	mz_model_ec_clear_counters, @function
mz_model_ec_clear_counters:
.LFB54:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	.LC47(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L317
	movl	$0, 15656(%rax)
	movl	$0, 15660(%rax)
	movl	$0, 15664(%rax)
	movl	$0, 15668(%rax)
.L317:
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE54:
	.size	mz_model_ec_clear_counters, .-mz_model_ec_clear_counters
	.section	.rodata.str1.8
	.align 8
.LC48:
	.string	"mz_model_ec_unit_pass: bad pair"
	.align 8
.LC49:
	.string	"mz_model_ec_unit_pass: x not 12 bits"
	.align 8
.LC50:
	.string	"mz_model_ec_unit_pass: xf not 16 bits"
	.align 8
.LC51:
	.string	"mz_model_ec_unit_pass: delta not 24 bits"
	.text
	.globl	mz_model_ec_unit_pass
	.type	mz_model_ec_unit_pass, @function
mz_model_ec_unit_pass:
.LFB56:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$56, %rsp
	.cfi_def_cfa_offset 112
	movl	%edi, %r14d
	movl	%esi, %r15d
	movl	%esi, 24(%rsp)
	movl	%edx, %ebx
	movl	%ecx, 8(%rsp)
	movl	%r8d, %ebp
	movl	%r9d, 16(%rsp)
	leaq	.LC48(%rip), %rsi
	call	echo_get
	movq	%rax, %r12
	movq	184(%rsp), %rax
	movl	$0, (%rax)
	movq	176(%rsp), %rax
	movl	$0, (%rax)
	movq	168(%rsp), %rax
	movl	$0, (%rax)
	movq	160(%rsp), %rax
	movl	$0, (%rax)
	movq	152(%rsp), %rax
	movl	$0, (%rax)
	movq	144(%rsp), %rax
	movl	$0, (%rax)
	testq	%r12, %r12
	je	.L320
	movslq	%r14d, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	leaq	echo_configs(%rip), %rdx
	movl	52(%rdx,%rax,4), %r13d
	leal	2048(%r15), %eax
	cmpl	$4095, %eax
	ja	.L334
.L322:
	leal	32768(%rbx), %eax
	cmpl	$65535, %eax
	ja	.L330
	movl	8(%rsp), %edx
	leal	32768(%rdx), %eax
	cmpl	$65535, %eax
	jbe	.L324
	jmp	.L323
.L334:
	movl	24(%rsp), %r15d
	movl	%r15d, %edx
	movl	%r14d, %esi
	leaq	.LC49(%rip), %rdi
	call	model_error
	movl	%r15d, %eax
	cltq
	movq	$-2048, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$2047, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 24(%rsp)
	jmp	.L322
.L330:
	movl	%ebx, %edx
.L323:
	movl	%r14d, %esi
	leaq	.LC50(%rip), %rdi
	call	model_error
	movslq	%ebx, %rbx
	movq	$-32768, %rax
	cmpq	%rax, %rbx
	cmovl	%rax, %rbx
	movl	$32767, %eax
	cmpq	%rax, %rbx
	cmovg	%rax, %rbx
	movslq	8(%rsp), %rax
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 8(%rsp)
.L324:
	leal	8388608(%rbp), %eax
	cmpl	$16777215, %eax
	ja	.L331
	movl	16(%rsp), %edx
	leal	8388608(%rdx), %eax
	cmpl	$16777215, %eax
	jbe	.L326
	jmp	.L325
.L331:
	movl	%ebp, %edx
.L325:
	movl	%r14d, %esi
	leaq	.LC51(%rip), %rdi
	call	model_error
	movslq	%ebp, %rbp
	movq	$-8388608, %rax
	cmpq	%rax, %rbp
	cmovl	%rax, %rbp
	movl	$8388607, %eax
	cmpq	%rax, %rbp
	cmovg	%rax, %rbp
	movslq	16(%rsp), %rax
	movq	$-8388608, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$8388607, %edx
	cmpq	%rdx, %rax
	cmovle	%rax, %rdx
	movq	%rdx, 16(%rsp)
.L326:
	cmpl	$0, 136(%rsp)
	jne	.L335
	cmpl	$0, 112(%rsp)
	setne	%al
	cmpl	$0, 128(%rsp)
	sete	%r14b
	movzbl	%r14b, %r14d
	andl	%eax, %r14d
	cmpl	$1, 120(%rsp)
	movl	$1, %r15d
	sbbl	$-1, %r15d
	pxor	%xmm0, %xmm0
	movups	%xmm0, 15672(%r12)
	movq	$0, 15688(%r12)
	movq	168(%rsp), %rax
	movl	$0, (%rax)
	movq	184(%rsp), %rax
	movl	$0, (%rax)
	subq	$8, %rsp
	.cfi_def_cfa_offset 120
	pushq	%rax
	.cfi_def_cfa_offset 128
	pushq	184(%rsp)
	.cfi_def_cfa_offset 136
	leaq	64(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 144
	pushq	%rbp
	.cfi_def_cfa_offset 152
	pushq	%r15
	.cfi_def_cfa_offset 160
	movl	%r14d, %r9d
	movl	%ebx, %r8d
	movl	72(%rsp), %ebp
	movl	%ebp, %ecx
	movl	$0, %edx
	movl	%r13d, %esi
	movq	%r12, %rdi
	call	echo_half
	movl	%eax, %ebx
	addq	$40, %rsp
	.cfi_def_cfa_offset 120
	pushq	192(%rsp)
	.cfi_def_cfa_offset 128
	pushq	184(%rsp)
	.cfi_def_cfa_offset 136
	leaq	68(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 144
	movl	48(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 152
	pushq	%r15
	.cfi_def_cfa_offset 160
	movl	%r14d, %r9d
	movl	56(%rsp), %r8d
	movl	%ebp, %ecx
	movl	$1, %edx
	movl	%r13d, %esi
	movq	%r12, %rdi
	call	echo_half
	movq	192(%rsp), %rcx
	movl	%ebx, (%rcx)
	movq	200(%rsp), %rcx
	movl	%eax, (%rcx)
	leal	0(%r13,%r13,2), %eax
	sall	$4, %eax
	movq	208(%rsp), %rcx
	movl	%eax, (%rcx)
	movl	15628(%r12), %eax
	addl	88(%rsp), %eax
	movq	224(%rsp), %rcx
	movl	%eax, (%rcx)
	movl	92(%rsp), %eax
	movl	%eax, 15628(%r12)
	addq	$48, %rsp
	.cfi_def_cfa_offset 112
.L320:
	addq	$56, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L335:
	.cfi_restore_state
	movl	%r14d, %edi
	call	echo_pair_clear
	jmp	.L320
	.cfi_endproc
.LFE56:
	.size	mz_model_ec_unit_pass, .-mz_model_ec_unit_pass
	.section	.rodata.str1.8
	.align 8
.LC52:
	.string	"mz_model_ec_unit_rails: bad pair"
	.text
	.globl	mz_model_ec_unit_rails
	.type	mz_model_ec_unit_rails, @function
mz_model_ec_unit_rails:
.LFB57:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rsi, %r14
	movq	%rdx, %r13
	movq	%rcx, %r12
	movq	%r8, %rbp
	movq	%r9, %rbx
	leaq	.LC52(%rip), %rsi
	call	echo_get
	testq	%rax, %rax
	je	.L337
	movl	15672(%rax), %edx
	movl	%edx, (%r14)
	movl	15676(%rax), %edx
	movl	%edx, 0(%r13)
	movl	15680(%rax), %edx
	movl	%edx, (%r12)
	movl	15684(%rax), %edx
	movl	%edx, 0(%rbp)
	movl	15688(%rax), %edx
	movl	%edx, (%rbx)
	movl	15692(%rax), %eax
.L338:
	movq	48(%rsp), %rdx
	movl	%eax, (%rdx)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L337:
	.cfi_restore_state
	movl	$0, (%r14)
	movl	$0, 0(%r13)
	movl	$0, (%r12)
	movl	$0, 0(%rbp)
	movl	$0, (%rbx)
	movl	$0, %eax
	jmp	.L338
	.cfi_endproc
.LFE57:
	.size	mz_model_ec_unit_rails, .-mz_model_ec_unit_rails
	.section	.rodata.str1.8
	.align 8
.LC53:
	.string	"mz_model_ec_pass_half_sat: bad pair"
	.text
	.globl	mz_model_ec_pass_half_sat
	.type	mz_model_ec_pass_half_sat, @function
mz_model_ec_pass_half_sat:
.LFB58:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	.LC53(%rip), %rsi
	call	echo_get
	movl	$0, %edx
	testq	%rax, %rax
	je	.L341
	movl	15632(%rax), %edx
.L341:
	movl	%edx, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE58:
	.size	mz_model_ec_pass_half_sat, .-mz_model_ec_pass_half_sat
	.section	.rodata.str1.1
.LC54:
	.string	"mz_model_vit_reset: bad pair"
	.text
	.globl	mz_model_vit_reset
	.type	mz_model_vit_reset, @function
mz_model_vit_reset:
.LFB75:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC54(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L345
	movl	%ebx, %edi
	call	vit_clear
.L345:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE75:
	.size	mz_model_vit_reset, .-mz_model_vit_reset
	.section	.rodata.str1.1
.LC55:
	.string	"mz_model_vit_symbol: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC56:
	.string	"mz_model_vit_symbol: bits not 3 to 6"
	.align 8
.LC57:
	.string	"mz_model_vit_symbol: y not 20 bits"
	.align 8
.LC58:
	.string	"mz_model_vit_symbol: no symbol 0 since the clear"
	.text
	.globl	mz_model_vit_symbol
	.type	mz_model_vit_symbol, @function
mz_model_vit_symbol:
.LFB80:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$120, %rsp
	.cfi_def_cfa_offset 176
	movl	%edi, %r12d
	movl	%esi, %r15d
	movl	%edx, %r14d
	movl	%ecx, %ebx
	movl	%r8d, 28(%rsp)
	movq	%r9, 16(%rsp)
	movl	$0, (%r9)
	movq	176(%rsp), %rax
	movl	$0, (%rax)
	movq	184(%rsp), %rax
	movl	$0, (%rax)
	movq	192(%rsp), %rax
	movl	$0, (%rax)
	leaq	.LC55(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L348
	leal	-3(%r14), %eax
	cmpl	$3, %eax
	ja	.L374
.L350:
	leal	524288(%r15), %eax
	cmpl	$1048575, %eax
	ja	.L375
.L351:
	testl	%ebx, %ebx
	jne	.L352
	movslq	%r12d, %rax
	imulq	$1640, %rax, %rax
	leaq	vit_pairs(%rip), %rdx
	cmpl	$0, (%rdx,%rax)
	jne	.L353
	movl	%r15d, %edx
	movl	%r12d, %esi
	leaq	.LC58(%rip), %rdi
	call	model_error
.L352:
	movl	%r12d, %edi
	call	vit_clear
	leaq	vit_pairs(%rip), %rax
	movslq	%r12d, %rcx
	imulq	$1640, %rcx, %rcx
	movl	$1, (%rax,%rcx)
	leaq	20(%rax,%rcx), %rax
	leaq	80+vit_pairs(%rip), %rdx
	addq	%rcx, %rdx
.L354:
	movl	$16256, (%rax)
	addq	$4, %rax
	cmpq	%rdx, %rax
	jne	.L354
	movslq	%r12d, %rax
	imulq	$1640, %rax, %rax
	leaq	vit_pairs(%rip), %rdx
	movl	$8388607, 1624(%rdx,%rax)
.L353:
	leaq	vit_pairs(%rip), %rdx
	movslq	%r12d, %r9
	imulq	$1640, %r9, %rcx
	leaq	(%rdx,%rcx), %rax
	movl	80(%rax), %ebx
	movl	%ebx, 24(%rsp)
	movq	8(%rax), %rbx
	movq	%rbx, %rdi
	andl	$63, %edi
	movq	%rdi, (%rsp)
	leaq	(%rdi,%rdi), %rax
	leaq	(%rax,%rdi), %rsi
	leaq	(%rcx,%rsi,8), %rcx
	movl	%r14d, 108(%rdx,%rcx)
	imulq	$410, %r9, %rcx
	leaq	23(%rcx,%rsi,2), %rax
	leaq	(%rdx,%rax,4), %r13
	movl	$0, %ebp
	movq	%r9, 8(%rsp)
.L355:
	movq	%r13, %rcx
	movl	%ebp, %edx
	movl	%r14d, %esi
	movl	%r15d, %edi
	call	mz_model_vit_branch@PLT
	movl	%eax, 96(%rsp,%rbp,4)
	addq	$1, %rbp
	addq	$4, %r13
	cmpq	$4, %rbp
	jne	.L355
	movq	8(%rsp), %r9
	movslq	%r12d, %rax
	imulq	$1640, %rax, %rax
	leaq	vit_pairs(%rip), %rdx
	movl	$0, 1628(%rdx,%rax)
	leaq	4+vit_pred(%rip), %rdx
	leaq	4+vit_subset(%rip), %rcx
	leaq	128(%rdx), %r11
	leaq	vit_pairs(%rip), %rdi
	movslq	%r12d, %r10
	imulq	$410, %r10, %r8
	movq	%rax, %r10
	addq	%rdi, %r10
	jmp	.L357
.L374:
	movl	%r14d, %edx
	movl	%r12d, %esi
	leaq	.LC56(%rip), %rdi
	call	model_error
	cmpl	$2, %r14d
	setg	%r14b
	movzbl	%r14b, %r14d
	leal	3(%r14,%r14,2), %r14d
	jmp	.L350
.L375:
	movl	%r15d, %edx
	movl	%r12d, %esi
	leaq	.LC57(%rip), %rdi
	call	model_error
	movq	%r15, %rdi
	salq	$44, %rdi
	movl	$44, %esi
	call	mz_model_asr64@PLT
	movl	%eax, %r15d
	jmp	.L351
.L356:
	addq	$8, %rdx
	addq	$8, %rcx
	cmpq	%r11, %rdx
	je	.L376
.L357:
	movl	-4(%rcx), %esi
	movl	-4(%rdx), %eax
	leaq	4(%rax,%r8), %rax
	movl	(%rdi,%rax,4), %eax
	addl	96(%rsp,%rsi,4), %eax
	movl	(%rcx), %ebp
	movl	(%rdx), %esi
	leaq	4(%r8,%rsi), %rsi
	movl	(%rdi,%rsi,4), %esi
	addl	96(%rsp,%rbp,4), %esi
	xorl	%esi, %eax
	testl	$131071, %eax
	jne	.L356
	addl	$1, 1628(%r10)
	jmp	.L356
.L376:
	imulq	$1640, %r9, %r13
	leaq	vit_pairs(%rip), %rbp
	leaq	16(%rbp,%r13), %r14
	leaq	32(%rsp), %rdx
	leaq	96(%rsp), %rsi
	movq	%r14, %rdi
	call	mz_model_vit_acs@PLT
	movl	%eax, %edx
	movslq	%r12d, %r15
	movq	(%rsp), %rax
	leaq	(%rax,%rax,2), %rax
	imulq	$1640, %r15, %r15
	leaq	(%r15,%rax,8), %rax
	movl	%edx, 88(%rbp,%rax)
	movdqa	32(%rsp), %xmm0
	movups	%xmm0, (%r14)
	movdqa	48(%rsp), %xmm1
	movups	%xmm1, 16(%r14)
	movdqa	64(%rsp), %xmm2
	movups	%xmm2, 32(%r14)
	movdqa	80(%rsp), %xmm3
	movups	%xmm3, 48(%r14)
	movq	%r14, %rdi
	call	mz_model_vit_best_state@PLT
	movl	%eax, %edx
	addq	%rbp, %r15
	movl	%eax, 84(%r15)
	movl	$0, 1632(%r15)
	addq	%r13, %rbp
	movl	$0, %eax
	leaq	vit_pairs(%rip), %rcx
	movslq	%edx, %r8
	movslq	%r12d, %rsi
	imulq	$410, %rsi, %rdi
	leaq	4(%r8,%rdi), %rdi
	movq	%r15, %rsi
	jmp	.L359
.L358:
	addq	$1, %rax
	cmpq	$16, %rax
	je	.L377
.L359:
	cmpl	%eax, %edx
	je	.L358
	movl	(%rcx,%rdi,4), %r14d
	cmpl	%r14d, 16(%rbp,%rax,4)
	jne	.L358
	addl	$1, 1632(%rsi)
	jmp	.L358
.L377:
	leaq	vit_pairs(%rip), %rax
	movslq	%edx, %rdx
	movslq	%r12d, %rcx
	imulq	$410, %rcx, %rsi
	leaq	4(%rdx,%rsi), %rdx
	movl	(%rax,%rdx,4), %edx
	imulq	$1640, %rcx, %rcx
	addq	%rcx, %rax
	movl	%edx, 80(%rax)
	movl	24(%rsp), %edi
	subl	%edi, %edx
	andl	$131071, %edx
	movq	192(%rsp), %rdi
	movl	%edx, (%rdi)
	addq	$1, 8(%rax)
	cmpq	$46, %rbx
	ja	.L378
.L348:
	addq	$120, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L378:
	.cfi_restore_state
	movq	%rcx, %rax
	leaq	vit_pairs(%rip), %rdx
	movl	84(%rdx,%rcx), %ecx
	leaq	-47(%rbx), %rdi
	leaq	-48(%rbx), %r9
	movq	%rdx, %rsi
	movq	%rax, %rdx
	leaq	vit_pred(%rip), %r8
	jmp	.L364
.L361:
	movl	%eax, %eax
	movl	%ecx, %ecx
	leaq	(%rax,%rcx,2), %rax
	movl	(%r8,%rax,4), %ecx
	subq	$1, %rbx
	cmpq	%rbx, %r9
	je	.L379
.L364:
	movq	%rbx, %r10
	andl	$63, %r10d
	leaq	(%r10,%r10,2), %rax
	leaq	(%rdx,%rax,8), %rax
	movl	88(%rsi,%rax), %eax
	shrl	%cl, %eax
	andl	$1, %eax
	cmpq	%rdi, %rbx
	jne	.L361
	movslq	%r12d, %rdx
	leaq	(%r10,%r10,2), %rsi
	imulq	$1640, %rdx, %rdx
	leaq	(%rdx,%rsi,8), %rdx
	leaq	vit_pairs(%rip), %rsi
	movl	108(%rsi,%rdx), %esi
	movl	$0, %r9d
	testl	%esi, %esi
	jle	.L363
	leaq	vit_pairs(%rip), %rdx
	movl	%eax, %eax
	movl	%ecx, %ecx
	leaq	(%rax,%rcx,2), %rcx
	leaq	vit_subset(%rip), %rax
	movl	(%rax,%rcx,4), %r8d
	movslq	%r12d, %rax
	leaq	(%r10,%r10,2), %r9
	imulq	$410, %rax, %rdi
	leaq	(%rdi,%r9,2), %rdi
	leaq	20(%r8,%rdi), %rdi
	movl	12(%rdx,%rdi,4), %r10d
	addl	%r10d, %r10d
	leaq	vit_input(%rip), %rdi
	orl	(%rdi,%rcx,4), %r10d
	imulq	$1640, %rax, %rax
	movl	1624(%rdx,%rax), %edx
	cmpl	$1, 28(%rsp)
	sbbl	%r11d, %r11d
	andl	$-13, %r11d
	addl	$17, %r11d
	movl	$0, %edi
	movl	$0, %r9d
.L365:
	movl	%r10d, %r8d
	movl	%edi, %ecx
	shrl	%cl, %r8d
	movl	%edx, %eax
	movl	%r11d, %ecx
	shrl	%cl, %eax
	xorl	%r8d, %eax
	movl	%edx, %ecx
	shrl	$22, %ecx
	xorl	%ecx, %eax
	andl	$1, %eax
	movl	%edi, %ecx
	sall	%cl, %eax
	orl	%eax, %r9d
	addl	%edx, %edx
	andl	$1, %r8d
	orl	%r8d, %edx
	andl	$8388607, %edx
	addl	$1, %edi
	cmpl	%esi, %edi
	jne	.L365
	movslq	%r12d, %r12
	imulq	$1640, %r12, %r12
	leaq	vit_pairs(%rip), %rax
	movl	%edx, 1624(%rax,%r12)
.L363:
	movq	16(%rsp), %rax
	movl	$1, (%rax)
	movq	176(%rsp), %rax
	movl	%r9d, (%rax)
	movq	184(%rsp), %rax
	movl	%esi, (%rax)
	jmp	.L348
.L379:
	movl	$0, %esi
	movl	$0, %r9d
	jmp	.L363
	.cfi_endproc
.LFE80:
	.size	mz_model_vit_symbol, .-mz_model_vit_symbol
	.section	.rodata.str1.1
.LC59:
	.string	"mz_model_vit_metric: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC60:
	.string	"mz_model_vit_metric: state not 0 to 15"
	.text
	.globl	mz_model_vit_metric
	.type	mz_model_vit_metric, @function
mz_model_vit_metric:
.LFB81:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC59(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L383
	cmpl	$15, %ebp
	ja	.L385
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	imulq	$410, %rbx, %rbx
	leaq	4(%rbp,%rbx), %rdx
	leaq	vit_pairs(%rip), %rax
	movl	(%rax,%rdx,4), %eax
.L380:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L385:
	.cfi_restore_state
	movl	%ebp, %edx
	movl	%ebx, %esi
	leaq	.LC60(%rip), %rdi
	call	model_error
	movl	$-1, %eax
	jmp	.L380
.L383:
	movl	$-1, %eax
	jmp	.L380
	.cfi_endproc
.LFE81:
	.size	mz_model_vit_metric, .-mz_model_vit_metric
	.section	.rodata.str1.1
.LC61:
	.string	"mz_model_vit_best: bad pair"
	.text
	.globl	mz_model_vit_best
	.type	mz_model_vit_best, @function
mz_model_vit_best:
.LFB82:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC61(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L388
	movslq	%ebx, %rbx
	imulq	$1640, %rbx, %rbx
	leaq	vit_pairs(%rip), %rax
	movl	84(%rax,%rbx), %eax
.L386:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L388:
	.cfi_restore_state
	movl	$-1, %eax
	jmp	.L386
	.cfi_endproc
.LFE82:
	.size	mz_model_vit_best, .-mz_model_vit_best
	.section	.rodata.str1.1
.LC62:
	.string	"mz_model_vit_ties: bad pair"
	.text
	.globl	mz_model_vit_ties
	.type	mz_model_vit_ties, @function
mz_model_vit_ties:
.LFB83:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movq	%rsi, %r12
	movq	%rdx, %rbp
	movl	$0, (%rsi)
	movl	$0, (%rdx)
	leaq	.LC62(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L390
	movslq	%ebx, %rbx
	imulq	$1640, %rbx, %rbx
	leaq	vit_pairs(%rip), %rax
	addq	%rbx, %rax
	movl	1628(%rax), %edx
	movl	%edx, (%r12)
	movl	1632(%rax), %eax
	movl	%eax, 0(%rbp)
.L390:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE83:
	.size	mz_model_vit_ties, .-mz_model_vit_ties
	.section	.rodata.str1.1
.LC63:
	.string	"mz_model_seq_set: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC64:
	.string	"mz_model_seq_set: offset not a sequencer register"
	.text
	.globl	mz_model_seq_set
	.type	mz_model_seq_set, @function
mz_model_seq_set:
.LFB87:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebp
	movl	%esi, %ebx
	movl	%edx, %r12d
	leaq	.LC63(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L393
	cmpl	$496, %ebx
	jg	.L395
	cmpl	$447, %ebx
	jle	.L415
	leal	-448(%rbx), %eax
	cmpl	$48, %eax
	ja	.L395
	movl	%eax, %eax
	leaq	.L401(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L401:
	.long	.L413-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L412-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L411-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L410-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L409-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L408-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L407-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L406-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L405-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L404-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L403-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L402-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L395-.L401
	.long	.L400-.L401
	.text
.L415:
	cmpl	$328, %ebx
	je	.L397
	cmpl	$384, %ebx
	jne	.L416
	leaq	seq_configs(%rip), %rcx
	movslq	%ebp, %rbp
	leaq	0(,%rbp,4), %rax
	leaq	(%rax,%rbp), %rdx
	salq	$4, %rdx
	movl	%r12d, %esi
	andl	$31, %esi
	movl	%esi, 4(%rcx,%rdx)
	shrl	$8, %r12d
	andl	$31, %r12d
	movl	%r12d, 8(%rcx,%rdx)
	jmp	.L393
.L416:
	cmpl	$44, %ebx
	jne	.L395
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, (%rdx,%rax)
.L393:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L397:
	.cfi_restore_state
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	shrl	$16, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 12(%rdx,%rax)
	jmp	.L393
.L413:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 16(%rdx,%rax)
	jmp	.L393
.L412:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 28(%rdx,%rax)
	jmp	.L393
.L411:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 32(%rdx,%rax)
	jmp	.L393
.L410:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 36(%rdx,%rax)
	jmp	.L393
.L409:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 40(%rdx,%rax)
	jmp	.L393
.L408:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$65535, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 48(%rdx,%rax)
	jmp	.L393
.L407:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 52(%rdx,%rax)
	jmp	.L393
.L406:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 56(%rdx,%rax)
	jmp	.L393
.L405:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 60(%rdx,%rax)
	jmp	.L393
.L404:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$1048575, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 64(%rdx,%rax)
	jmp	.L393
.L403:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 68(%rdx,%rax)
	jmp	.L393
.L402:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$16777215, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 72(%rdx,%rax)
	jmp	.L393
.L400:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	salq	$4, %rax
	andl	$65535, %r12d
	leaq	seq_configs(%rip), %rdx
	movl	%r12d, 76(%rdx,%rax)
	jmp	.L393
.L395:
	movl	%ebx, %edx
	movl	%ebp, %esi
	leaq	.LC64(%rip), %rdi
	call	model_error
	jmp	.L393
	.cfi_endproc
.LFE87:
	.size	mz_model_seq_set, .-mz_model_seq_set
	.section	.rodata.str1.1
.LC65:
	.string	"mz_model_seq_guard: bad pair"
	.text
	.globl	mz_model_seq_guard
	.type	mz_model_seq_guard, @function
mz_model_seq_guard:
.LFB91:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC65(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L419
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	subl	$2, %eax
	movl	$0, %edx
	cmpl	$2, %eax
	ja	.L417
	movslq	%ebx, %rbx
	movq	%rbx, %rdx
	salq	$4, %rdx
	addq	%rbx, %rdx
	leaq	(%rbx,%rbx,4), %rax
	salq	$4, %rax
	leaq	seqs(%rip), %rsi
	leaq	seq_configs(%rip), %rcx
	movl	48(%rcx,%rax), %eax
	cmpl	%eax, 8(%rsi,%rdx,4)
	setb	%dl
	movzbl	%dl, %edx
.L417:
	movl	%edx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L419:
	.cfi_restore_state
	movl	$0, %edx
	jmp	.L417
	.cfi_endproc
.LFE91:
	.size	mz_model_seq_guard, .-mz_model_seq_guard
	.section	.rodata.str1.1
.LC66:
	.string	"mz_model_seq_symbol: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC67:
	.string	"mz_model_seq_symbol: forced state not -1 to 8"
	.align 8
.LC68:
	.string	"mz_model_seq_symbol: dg_0 or residual_0 not 20 bits"
	.align 8
.LC69:
	.string	"mz_model_seq_symbol: slicer error not 16 bits"
	.align 8
.LC70:
	.string	"mz_model_seq_symbol: growth not 0 to 8128"
	.text
	.globl	mz_model_seq_symbol
	.type	mz_model_seq_symbol, @function
mz_model_seq_symbol:
.LFB95:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, %ebx
	movl	%esi, 12(%rsp)
	movl	%edx, 28(%rsp)
	movl	%ecx, 24(%rsp)
	movl	%r8d, %r14d
	movl	%r8d, 8(%rsp)
	movl	%r9d, %ebp
	movq	192(%rsp), %rax
	movl	$0, (%rax)
	movq	184(%rsp), %rax
	movl	$0, (%rax)
	leaq	.LC66(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L422
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	movq	184(%rsp), %rsi
	movl	%eax, (%rsi)
	leal	1(%r14), %eax
	cmpl	$9, %eax
	ja	.L490
.L424:
	leal	524288(%rbp), %eax
	cmpl	$1048575, %eax
	ja	.L478
	movl	96(%rsp), %eax
	addl	$524288, %eax
	cmpl	$1048575, %eax
	jbe	.L426
	movl	96(%rsp), %edx
	jmp	.L425
.L490:
	movl	8(%rsp), %edx
	movl	%ebx, %esi
	leaq	.LC67(%rip), %rdi
	call	model_error
	movl	$-1, 8(%rsp)
	jmp	.L424
.L478:
	movl	%ebp, %edx
.L425:
	movl	%ebx, %esi
	leaq	.LC68(%rip), %rdi
	call	model_error
.L426:
	movl	104(%rsp), %eax
	addl	$32768, %eax
	cmpl	$65535, %eax
	ja	.L491
.L427:
	cmpl	$0, 112(%rsp)
	setne	(%rsp)
	movzbl	(%rsp), %eax
	cmpl	$8128, 120(%rsp)
	jbe	.L428
	testb	%al, %al
	jne	.L492
.L428:
	movslq	%ebp, %rdi
	leaq	seqs(%rip), %r13
	movslq	%ebx, %rbp
	movq	%rbp, %r12
	salq	$4, %r12
	leaq	(%r12,%rbp), %rax
	movl	48(%r13,%rax,4), %r15d
	leaq	0(,%rbp,4), %r14
	leaq	(%r14,%rbp), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rsi
	movl	4(%rsi,%rax), %esi
	imulq	%rdi, %rdi
	shrq	$6, %rdi
	movl	$4294967295, %eax
	cmpq	%rax, %rdi
	cmova	%rax, %rdi
	movl	%r15d, %eax
	subq	%rax, %rdi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	leaq	(%r12,%rbp), %rax
	addl	%edx, %r15d
	movl	%r15d, 48(%r13,%rax,4)
	movslq	96(%rsp), %rax
	leaq	(%r12,%rbp), %rdx
	movl	52(%r13,%rdx,4), %r15d
	imulq	%rax, %rax
	shrq	$6, %rax
	movq	%rax, %rcx
	movl	$4294967295, %eax
	cmpq	%rax, %rcx
	cmovbe	%rcx, %rax
	movq	%rax, %rcx
	leaq	(%r14,%rbp), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rsi
	movl	4(%rsi,%rax), %esi
	movl	%r15d, %eax
	movq	%rcx, 16(%rsp)
	movq	%rcx, %rdi
	subq	%rax, %rdi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	leaq	(%r12,%rbp), %rax
	addl	%edx, %r15d
	movl	%r15d, 52(%r13,%rax,4)
	movslq	104(%rsp), %rdi
	movl	56(%r13,%rax,4), %r15d
	leaq	(%r14,%rbp), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rsi
	movl	4(%rsi,%rax), %esi
	imulq	%rdi, %rdi
	movl	%r15d, %eax
	subq	%rax, %rdi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	leaq	(%r12,%rbp), %rax
	addl	%edx, %r15d
	movl	%r15d, 56(%r13,%rax,4)
	movl	60(%r13,%rax,4), %r15d
	addq	%rbp, %r14
	salq	$4, %r14
	leaq	seq_configs(%rip), %rsi
	movl	8(%rsi,%r14), %esi
	movl	%r15d, %eax
	movq	16(%rsp), %rdi
	subq	%rax, %rdi
	call	mz_model_asr64@PLT
	addq	%rbp, %r12
	addl	%eax, %r15d
	movl	%r15d, 60(%r13,%r12,4)
	cmpl	$0, 128(%rsp)
	je	.L429
	movl	$0, 64(%r13,%r12,4)
.L429:
	cmpl	$0, 136(%rsp)
	setne	%r13b
	cmpb	$0, (%rsp)
	je	.L430
	testb	%r13b, %r13b
	jne	.L493
.L430:
	movslq	%ebx, %rax
	movq	%rax, %rdx
	salq	$4, %rdx
	addq	%rax, %rdx
	leaq	seqs(%rip), %rcx
	movl	60(%rcx,%rdx,4), %r12d
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rdx
	movl	60(%rdx,%rax), %ebp
	cmpl	$0, 8(%rsp)
	js	.L494
	movl	8(%rsp), %eax
	cmpl	$8, %eax
	je	.L463
.L462:
	leaq	seqs(%rip), %rsi
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	leaq	(%rdx,%rcx), %rdi
	movl	24(%rsp), %r11d
	movl	%r11d, 40(%rsi,%rdi,4)
	movl	12(%rsp), %r10d
	movl	%r10d, 44(%rsi,%rdi,4)
	movl	(%rsi,%rdi,4), %edx
	leal	-5(%rdx), %ecx
	cmpl	$1, %ecx
	ja	.L464
	leal	-5(%rax), %ecx
	movl	$0, %esi
	cmpl	$1, %ecx
	ja	.L465
	leaq	seqs(%rip), %rsi
	movl	24(%rsi,%rdi,4), %esi
	addl	$1, %esi
.L465:
	movslq	%ebx, %rdi
	movq	%rdi, %rcx
	salq	$4, %rcx
	addq	%rdi, %rcx
	leaq	seqs(%rip), %rdi
	movl	%esi, 24(%rdi,%rcx,4)
.L464:
	cmpl	%eax, %edx
	je	.L466
	leaq	seqs(%rip), %rsi
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	leaq	(%rdx,%rcx), %rdi
	movl	$0, 8(%rsi,%rdi,4)
	movl	$0, 12(%rsi,%rdi,4)
	movl	$0, 16(%rsi,%rdi,4)
	movl	$0, 20(%rsi,%rdi,4)
	cmpl	$5, %eax
	je	.L495
.L467:
	testl	$-9, %eax
	jne	.L470
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	$0, 4(%rcx,%rdx,4)
.L470:
	cmpl	$0, 8(%rsp)
	js	.L471
.L468:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	$0, 4(%rcx,%rdx,4)
.L471:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	%eax, (%rcx,%rdx,4)
	cmpl	$1, %eax
	jbe	.L486
	cmpl	$8, %eax
	je	.L486
	cmpl	$3, %eax
	jne	.L474
	movslq	%ebx, %rdx
	movq	%rdx, %rcx
	salq	$4, %rcx
	addq	%rdx, %rcx
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	leaq	seqs(%rip), %rdi
	leaq	seq_configs(%rip), %rsi
	movl	12(%rsi,%rdx), %esi
	cmpl	%esi, 8(%rdi,%rcx,4)
	jne	.L474
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	movl	$1, 32(%rdi,%rdx,4)
	jmp	.L474
.L491:
	movl	104(%rsp), %edx
	movl	%ebx, %esi
	leaq	.LC69(%rip), %rdi
	call	model_error
	jmp	.L427
.L492:
	movl	120(%rsp), %edx
	movl	%ebx, %esi
	leaq	.LC70(%rip), %rdi
	call	model_error
	jmp	.L428
.L493:
	leaq	seqs(%rip), %r15
	movslq	%ebx, %r12
	movq	%r12, %r14
	salq	$4, %r14
	leaq	(%r14,%r12), %rax
	movl	64(%r15,%rax,4), %ebp
	leaq	(%r12,%r12,4), %rax
	salq	$4, %rax
	leaq	seq_configs(%rip), %rdx
	movl	4(%rdx,%rax), %esi
	movslq	120(%rsp), %rdi
	salq	$8, %rdi
	movl	%ebp, %eax
	subq	%rax, %rdi
	call	mz_model_asr64@PLT
	addq	%r12, %r14
	addl	%eax, %ebp
	andl	$16777215, %ebp
	movl	%ebp, 64(%r15,%r14,4)
	jmp	.L430
.L494:
	cmpl	$0, 28(%rsp)
	jne	.L432
	movslq	%ebx, %rax
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	cmpl	$0, (%rdx,%rax)
	jne	.L433
.L432:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
.L434:
	cmpl	$8, %eax
	jne	.L462
.L476:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	cmpl	$8, (%rdx,%rax,4)
	je	.L463
	cmpl	$0, 8(%rsp)
	jns	.L463
	movq	192(%rsp), %rax
	orl	$1, (%rax)
.L463:
	leaq	seqs(%rip), %rcx
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	leaq	(%rax,%rdx), %rsi
	movl	24(%rsp), %edi
	movl	%edi, 40(%rcx,%rsi,4)
	movl	12(%rsp), %edi
	movl	%edi, 44(%rcx,%rsi,4)
	movl	(%rcx,%rsi,4), %edx
	leal	-5(%rdx), %eax
	cmpl	$1, %eax
	jbe	.L496
	movl	%edx, %eax
	cmpl	$8, %edx
	je	.L466
	leaq	seqs(%rip), %rcx
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	leaq	(%rax,%rdx), %rsi
	movl	$0, 8(%rcx,%rsi,4)
	movl	$0, 12(%rcx,%rsi,4)
	movl	$0, 16(%rcx,%rsi,4)
	movl	$0, 20(%rcx,%rsi,4)
	movl	$8, %eax
	jmp	.L467
.L433:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	cmpl	$0, 4(%rdx,%rax,4)
	jne	.L435
	movq	%rdx, %r15
	movslq	%ebx, %r14
	movq	%r14, %rax
	salq	$4, %rax
	movq	%rax, (%rsp)
	addq	%r14, %rax
	movl	(%rdx,%rax,4), %edi
	movl	12(%rsp), %esi
	call	segment_of
	movl	%eax, %edx
	movq	(%rsp), %rax
	addq	%r14, %rax
	movl	%edx, 4(%r15,%rax,4)
.L435:
	leaq	seqs(%rip), %rsi
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	leaq	(%rax,%rdx), %rcx
	movl	8(%rsi,%rcx,4), %ecx
	addl	$1, %ecx
	addq	%rdx, %rax
	movl	4(%rsi,%rax,4), %esi
	cmpl	$6, %esi
	movl	28(%rsp), %eax
	cmovle	%esi, %eax
	cltq
	leaq	(%rdx,%rdx,4), %rdi
	leaq	4(%rax,%rdi,4), %rdi
	leaq	seq_configs(%rip), %rax
	movl	4(%rax,%rdi,4), %edi
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	cmpl	$7, %eax
	ja	.L434
	movl	%eax, %edx
	leaq	.L438(%rip), %r8
	movslq	(%r8,%rdx,4), %rdx
	addq	%r8, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L438:
	.long	.L443-.L438
	.long	.L442-.L438
	.long	.L441-.L438
	.long	.L441-.L438
	.long	.L440-.L438
	.long	.L439-.L438
	.long	.L439-.L438
	.long	.L437-.L438
	.text
.L443:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	$1, 4(%rdx,%rax,4)
	movl	$1, %eax
	jmp	.L462
.L442:
	movslq	%ebx, %rsi
	movq	%rsi, %rdx
	salq	$4, %rdx
	addq	%rsi, %rdx
	leaq	seqs(%rip), %rsi
	cmpl	$0, 16(%rsi,%rdx,4)
	je	.L445
	cmpl	%ebp, %r12d
	jb	.L462
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	movl	$2, 4(%rsi,%rax,4)
	movl	$3, %eax
	jmp	.L462
.L445:
	movl	$0, %esi
	cmpl	%ebp, %r12d
	jnb	.L446
	movslq	%ebx, %rsi
	movq	%rsi, %rdx
	salq	$4, %rdx
	addq	%rsi, %rdx
	leaq	seqs(%rip), %rsi
	movl	12(%rsi,%rdx,4), %esi
	addl	$1, %esi
.L446:
	movslq	%ebx, %rdx
	movq	%rdx, %rdi
	salq	$4, %rdi
	addq	%rdx, %rdi
	leaq	seqs(%rip), %r8
	movl	%esi, 12(%r8,%rdi,4)
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	leaq	seq_configs(%rip), %rdi
	cmpl	16(%rdi,%rdx), %esi
	jb	.L447
	cmpl	$0, 12(%rsp)
	je	.L497
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	$1, 16(%rcx,%rdx,4)
	jmp	.L462
.L497:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	movl	$2, 4(%r8,%rax,4)
	movl	$2, %eax
	jmp	.L462
.L447:
	movslq	%ebx, %rdx
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	leaq	seq_configs(%rip), %rsi
	cmpl	56(%rsi,%rdx), %ecx
	jb	.L462
	jmp	.L449
.L441:
	cmpl	%edi, %ecx
	jb	.L434
	cmpl	$0, 12(%rsp)
	sete	%dl
	cmpl	$2, %esi
	jne	.L450
	testb	%dl, %dl
	jne	.L498
.L450:
	cmpl	$2, %esi
	je	.L499
	cmpl	$3, %esi
	jne	.L452
	testb	%dl, %dl
	jne	.L500
.L452:
	cmpl	$2, %eax
	je	.L501
.L453:
	cmpl	$3, %esi
	je	.L502
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	$5, 4(%rdx,%rax,4)
	movl	$4, %eax
	jmp	.L462
.L498:
	movslq	%ebx, %rax
	imulq	$68, %rax, %rax
	leaq	seqs(%rip), %rdx
	movl	$3, 4(%rdx,%rax)
	movl	$3, %eax
	jmp	.L462
.L499:
	movslq	%ebx, %rax
	imulq	$68, %rax, %rax
	leaq	seqs(%rip), %rdx
	movl	$3, 4(%rdx,%rax)
	movl	%esi, %eax
	jmp	.L462
.L500:
	movslq	%ebx, %rax
	imulq	$68, %rax, %rax
	leaq	seqs(%rip), %rdx
	movl	$4, 4(%rdx,%rax)
	movl	$2, %eax
	jmp	.L462
.L501:
	leaq	seqs(%rip), %r9
	movslq	%ebx, %rdx
	movq	%rdx, %rcx
	salq	$4, %rcx
	leaq	(%rcx,%rdx), %rdi
	movl	48(%r9,%rdi,4), %r8d
	leaq	(%rdx,%rdx,4), %rdi
	salq	$4, %rdi
	leaq	seq_configs(%rip), %r10
	movl	64(%r10,%rdi), %edi
	addq	%rdx, %rcx
	movl	52(%r9,%rcx,4), %edx
	imulq	%rdi, %rdx
	cmpq	%rdx, %r8
	jnb	.L453
	jmp	.L449
.L502:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	$4, 4(%rdx,%rax,4)
	movl	%esi, %eax
	jmp	.L462
.L440:
	cmpl	%edi, %ecx
	jb	.L462
	movslq	%ebx, %rax
	movq	%rax, %rdx
	salq	$4, %rdx
	addq	%rax, %rdx
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	leaq	seqs(%rip), %rcx
	leaq	seq_configs(%rip), %rsi
	movl	56(%rcx,%rdx,4), %ecx
	cmpl	%ecx, 68(%rsi,%rax)
	jb	.L481
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	$6, 4(%rdx,%rax,4)
	movq	192(%rsp), %rax
	orl	$4, (%rax)
	movl	$5, %eax
	jmp	.L462
.L439:
	cmpl	$5, %eax
	je	.L503
	cmpl	$6, %eax
	je	.L504
	cmpl	$7, %eax
	je	.L458
.L456:
	movslq	%ebx, %rdx
	movq	%rdx, %rcx
	salq	$4, %rcx
	addq	%rdx, %rcx
	leaq	seqs(%rip), %rsi
	movl	24(%rsi,%rcx,4), %ecx
	addl	$1, %ecx
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	leaq	seq_configs(%rip), %rsi
	cmpl	52(%rsi,%rdx), %ecx
	jnb	.L505
.L458:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	$7, 4(%rcx,%rdx,4)
	jmp	.L434
.L503:
	cmpl	$0, 144(%rsp)
	je	.L456
	cmpl	$0, 168(%rsp)
	je	.L456
	movl	160(%rsp), %edx
	orl	152(%rsp), %edx
	je	.L456
	movq	192(%rsp), %rax
	orl	$8, (%rax)
	movl	$6, %eax
	jmp	.L456
.L504:
	cmpl	$0, 176(%rsp)
	je	.L456
	testb	%r13b, %r13b
	je	.L456
	movl	$7, %eax
	jmp	.L458
.L505:
	movq	192(%rsp), %rax
	andl	$-9, (%rax)
	movl	$4, %eax
	jmp	.L449
.L437:
	cmpl	%ebp, %r12d
	jb	.L460
	movslq	%ebx, %rdx
	movq	%rdx, %rsi
	salq	$4, %rsi
	addq	%rdx, %rsi
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	movl	$0, %ecx
	leaq	seqs(%rip), %rdi
	leaq	seq_configs(%rip), %r8
	movl	64(%rdi,%rsi,4), %esi
	cmpl	%esi, 72(%r8,%rdx)
	jnb	.L461
.L460:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	20(%rcx,%rdx,4), %ecx
	addl	$1, %ecx
.L461:
	movslq	%ebx, %rdx
	movq	%rdx, %rsi
	salq	$4, %rsi
	addq	%rdx, %rsi
	leaq	seqs(%rip), %rdi
	movl	%ecx, 20(%rdi,%rsi,4)
	leaq	(%rdx,%rdx,4), %rdx
	salq	$4, %rdx
	leaq	seq_configs(%rip), %rsi
	cmpl	76(%rsi,%rdx), %ecx
	jb	.L462
	movq	192(%rsp), %rax
	orl	$2, (%rax)
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	movl	$1, 4(%rdi,%rax,4)
	movl	$1, %eax
	jmp	.L462
.L496:
	movl	$8, %eax
	movl	$0, %esi
	jmp	.L465
.L495:
	movl	$0, 24(%rsi,%rdi,4)
	cmpl	$0, 8(%rsp)
	jns	.L468
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	%eax, (%rcx,%rdx,4)
	jmp	.L474
.L466:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	8(%rcx,%rdx,4), %edx
	cmpl	$1048574, %edx
	ja	.L470
	movslq	%ebx, %rsi
	movq	%rsi, %rcx
	salq	$4, %rcx
	addq	%rsi, %rcx
	addl	$1, %edx
	leaq	seqs(%rip), %rsi
	movl	%edx, 8(%rsi,%rcx,4)
	jmp	.L470
.L486:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	$0, 32(%rcx,%rdx,4)
.L474:
	movslq	%ebx, %rbx
	movq	%rbx, %rdx
	salq	$4, %rdx
	addq	%rdx, %rbx
	leaq	seqs(%rip), %rdx
	movl	136(%rsp), %ecx
	movl	%ecx, 36(%rdx,%rbx,4)
	movq	184(%rsp), %rbx
	movl	%eax, (%rbx)
.L422:
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L481:
	.cfi_restore_state
	movl	$3, %eax
.L449:
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	leaq	seqs(%rip), %rcx
	movl	%eax, 28(%rcx,%rdx,4)
	jmp	.L476
	.cfi_endproc
.LFE95:
	.size	mz_model_seq_symbol, .-mz_model_seq_symbol
	.section	.rodata.str1.1
.LC71:
	.string	"mz_model_seq_status: bad pair"
	.text
	.globl	mz_model_seq_status
	.type	mz_model_seq_status, @function
mz_model_seq_status:
.LFB96:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	leaq	.LC71(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L518
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	cmpl	$0, 40(%rdx,%rax,4)
	jne	.L519
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %ebp
	movl	$0, %edx
	testl	$-9, %ebp
	jne	.L522
.L509:
	cmpl	$1, %ebp
	jne	.L508
	movslq	%ebx, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	addq	%rcx, %rax
	leaq	seqs(%rip), %rcx
	cmpl	$0, 16(%rcx,%rax,4)
	je	.L511
	orl	$16, %edx
.L511:
	movslq	%ebx, %rax
	movq	%rax, %rcx
	salq	$4, %rcx
	addq	%rax, %rcx
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	leaq	seqs(%rip), %rdi
	leaq	seq_configs(%rip), %rsi
	movl	60(%rsi,%rax), %eax
	cmpl	%eax, 60(%rdi,%rcx,4)
	jnb	.L517
	jmp	.L513
.L522:
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	4(%rdx,%rax,4), %edx
	testl	%edx, %edx
	jne	.L509
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	seqs(%rip), %rdx
	movl	44(%rdx,%rax,4), %esi
	movl	%ebp, %edi
	call	segment_of
	movl	%eax, %edx
	jmp	.L509
.L519:
	movl	$0, %edx
.L508:
	movslq	%ebx, %rax
	movq	%rax, %rcx
	salq	$4, %rcx
	addq	%rax, %rcx
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	leaq	seqs(%rip), %rdi
	leaq	seq_configs(%rip), %rsi
	movl	60(%rsi,%rax), %eax
	cmpl	%eax, 60(%rdi,%rcx,4)
	jb	.L512
.L517:
	orl	$32, %edx
.L512:
	movslq	%ebx, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	addq	%rcx, %rax
	leaq	seqs(%rip), %rcx
	movl	(%rcx,%rax,4), %eax
	subl	$2, %eax
	cmpl	$2, %eax
	ja	.L513
	movslq	%ebx, %rax
	movq	%rax, %rcx
	salq	$4, %rcx
	addq	%rax, %rcx
	leaq	(%rax,%rax,4), %rax
	salq	$4, %rax
	leaq	seqs(%rip), %rdi
	leaq	seq_configs(%rip), %rsi
	movl	48(%rsi,%rax), %eax
	cmpl	%eax, 8(%rdi,%rcx,4)
	jnb	.L513
	orl	$64, %edx
.L513:
	movslq	%ebx, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	addq	%rcx, %rax
	leaq	seqs(%rip), %rcx
	cmpl	$0, 36(%rcx,%rax,4)
	je	.L514
	orb	$-128, %dl
.L514:
	leaq	seqs(%rip), %rsi
	movslq	%ebx, %rbx
	movq	%rbx, %rcx
	salq	$4, %rcx
	leaq	(%rcx,%rbx), %rax
	movl	28(%rsi,%rax,4), %eax
	sall	$8, %eax
	orl	%edx, %eax
	addq	%rbx, %rcx
	cmpl	$0, 32(%rsi,%rcx,4)
	je	.L506
	orb	$8, %ah
.L506:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L518:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L506
	.cfi_endproc
.LFE96:
	.size	mz_model_seq_status, .-mz_model_seq_status
	.section	.rodata.str1.1
.LC72:
	.string	"mz_model_seq_count: bad pair"
	.text
	.globl	mz_model_seq_count
	.type	mz_model_seq_count, @function
mz_model_seq_count:
.LFB97:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC72(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L525
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	8(%rdx,%rax,4), %eax
.L523:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L525:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L523
	.cfi_endproc
.LFE97:
	.size	mz_model_seq_count, .-mz_model_seq_count
	.section	.rodata.str1.8
	.align 8
.LC73:
	.string	"mz_model_seq_monitor: bad pair"
	.align 8
.LC74:
	.string	"mz_model_seq_monitor: no such monitor"
	.text
	.globl	mz_model_seq_monitor
	.type	mz_model_seq_monitor, @function
mz_model_seq_monitor:
.LFB98:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC73(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L536
	cmpl	$4, %ebp
	ja	.L529
	movl	%ebp, %ebp
	leaq	.L531(%rip), %rdx
	movslq	(%rdx,%rbp,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L531:
	.long	.L535-.L531
	.long	.L534-.L531
	.long	.L533-.L531
	.long	.L532-.L531
	.long	.L530-.L531
	.text
.L535:
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	48(%rdx,%rax,4), %eax
	jmp	.L527
.L534:
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	52(%rdx,%rax,4), %eax
	jmp	.L527
.L533:
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	56(%rdx,%rax,4), %eax
	jmp	.L527
.L532:
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	60(%rdx,%rax,4), %eax
	jmp	.L527
.L530:
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	64(%rdx,%rax,4), %eax
	jmp	.L527
.L529:
	movl	%ebp, %edx
	movl	%ebx, %esi
	leaq	.LC74(%rip), %rdi
	call	model_error
	movl	$0, %eax
	jmp	.L527
.L536:
	movl	$0, %eax
.L527:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE98:
	.size	mz_model_seq_monitor, .-mz_model_seq_monitor
	.section	.rodata.str1.1
.LC75:
	.string	"mz_model_seq_state: bad pair"
	.text
	.globl	mz_model_seq_state
	.type	mz_model_seq_state, @function
mz_model_seq_state:
.LFB99:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC75(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L540
	movslq	%ebx, %rbx
	movq	%rbx, %rax
	salq	$4, %rax
	addq	%rbx, %rax
	leaq	seqs(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
.L538:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L540:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L538
	.cfi_endproc
.LFE99:
	.size	mz_model_seq_state, .-mz_model_seq_state
	.section	.rodata.str1.1
.LC76:
	.string	"mz_model_rxd_enable: bad pair"
	.text
	.globl	mz_model_rxd_enable
	.type	mz_model_rxd_enable, @function
mz_model_rxd_enable:
.LFB123:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC76(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L542
	movslq	%ebx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	subq	%rdx, %rax
	testl	%ebp, %ebp
	setne	%cl
	movzbl	%cl, %ecx
	leaq	echo_configs(%rip), %rdx
	movl	%ecx, 56(%rdx,%rax,4)
	movl	%ebx, %edi
	call	rxd_clear
.L542:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE123:
	.size	mz_model_rxd_enable, .-mz_model_rxd_enable
	.section	.rodata.str1.1
.LC77:
	.string	"mz_model_rxd_symbol: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC78:
	.string	"mz_model_rxd_symbol: decision model not enabled"
	.align 8
.LC79:
	.string	"mz_model_rxd_symbol: not one receive call before this call"
	.align 8
.LC80:
	.string	"mz_model_rxd_symbol: rx_bits not 3 to 6"
	.text
	.globl	mz_model_rxd_symbol
	.type	mz_model_rxd_symbol, @function
mz_model_rxd_symbol:
.LFB124:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movl	%edi, %r14d
	movl	%esi, 40(%rsp)
	movl	%edx, %ebx
	movl	%ecx, 20(%rsp)
	movl	%r8d, 4(%rsp)
	movq	%r9, 8(%rsp)
	movq	184(%rsp), %rax
	movl	$0, (%rax)
	movq	176(%rsp), %rax
	movl	$0, (%rax)
	movq	168(%rsp), %rax
	movl	$0, (%rax)
	movq	160(%rsp), %rax
	movl	$0, (%rax)
	movq	152(%rsp), %rax
	movl	$0, (%rax)
	movq	144(%rsp), %rax
	movl	$0, (%rax)
	movq	136(%rsp), %rax
	movl	$0, (%rax)
	movq	128(%rsp), %rax
	movl	$0, (%rax)
	movl	$0, (%r9)
	leaq	.LC77(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L545
	movslq	%r14d, %r13
	imulq	$15696, %r13, %rdx
	leaq	echoes(%rip), %rax
	leaq	(%rdx,%rax), %r15
	movq	%r13, %rax
	salq	$4, %rax
	subq	%r13, %rax
	leaq	echo_configs(%rip), %rdx
	cmpl	$0, 56(%rdx,%rax,4)
	je	.L618
	movslq	%r14d, %rax
	imulq	$15696, %rax, %rdx
	leaq	echoes(%rip), %rcx
	movl	15624(%rcx,%rdx), %edx
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rcx
	movl	932(%rcx,%rax), %eax
	leal	1(%rax), %ecx
	cmpl	%ecx, %edx
	jne	.L619
.L548:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rdx
	imulq	$15696, %rax, %rax
	leaq	echoes(%rip), %rcx
	movl	15624(%rcx,%rax), %ecx
	leaq	rxds(%rip), %rax
	movl	%ecx, 932(%rax,%rdx)
	movl	4(%rsp), %eax
	subl	$3, %eax
	cmpl	$3, %eax
	ja	.L620
.L549:
	movslq	%r14d, %rax
	imulq	$15696, %rax, %rcx
	leaq	echoes(%rip), %rdx
	addq	%rcx, %rdx
	movl	15608(%rdx), %esi
	movl	%esi, (%rsp)
	movl	15604(%rdx), %esi
	movl	%esi, 16(%rsp)
	imulq	$936, %rax, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 896(%rax)
	movl	$0, 908(%rax)
	movl	$0, 916(%rax)
	movl	$0, 928(%rax)
	movq	$-1, 888(%rax)
	cmpl	$0, 788(%rax)
	je	.L550
	testl	%ebx, %ebx
	je	.L621
.L550:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 792(%rdx,%rax)
	je	.L555
	cmpl	$0, 20(%rsp)
	je	.L622
.L555:
	imulq	$936, %r13, %rbp
	leaq	rxds(%rip), %rbx
	leaq	384(%rbx,%rbp), %rsi
	leaq	388(%rbx,%rbp), %rdi
	movl	$60, %edx
	call	memmove@PLT
	leaq	448(%rbx,%rbp), %rsi
	leaq	452(%rbx,%rbp), %rdi
	movl	$60, %edx
	call	memmove@PLT
	movslq	%r14d, %rcx
	imulq	$936, %rcx, %rax
	addq	%rbx, %rax
	imulq	$15696, %rcx, %rsi
	leaq	echoes(%rip), %rdx
	addq	%rsi, %rdx
	movl	15636(%rdx), %esi
	movl	%esi, 384(%rax)
	movl	15640(%rdx), %edx
	movl	%edx, 448(%rax)
	leaq	0(,%rcx,8), %rax
	subq	%rcx, %rax
	leaq	rxd_configs(%rip), %rdx
	movl	(%rdx,%rax,4), %r8d
	addq	%rbp, %rbx
	movl	$0, %edx
	movl	$0, %edi
	movq	%rcx, %rsi
	leaq	0(,%rcx,8), %rax
	subq	%rcx, %rax
	leaq	rxd_configs(%rip), %rcx
	leaq	(%rcx,%rax,4), %r10
	leaq	rxds(%rip), %r9
	imulq	$234, %rsi, %rsi
	jmp	.L562
.L618:
	movl	$0, %edx
	movl	%r14d, %esi
	leaq	.LC78(%rip), %rdi
	call	model_error
	jmp	.L545
.L619:
	subl	%eax, %edx
	movl	%r14d, %esi
	leaq	.LC79(%rip), %rdi
	call	model_error
	jmp	.L548
.L620:
	movl	4(%rsp), %ebp
	movl	%ebp, %edx
	movl	%r14d, %esi
	leaq	.LC80(%rip), %rdi
	call	model_error
	cmpl	$2, %ebp
	setg	%al
	movzbl	%al, %eax
	leal	3(%rax,%rax,2), %eax
	movl	%eax, 4(%rsp)
	jmp	.L549
.L621:
	movslq	%r14d, %rdx
	leaq	0(,%rdx,8), %rax
	subq	%rdx, %rax
	leaq	rxd_configs(%rip), %rdx
	movl	8(%rdx,%rax,4), %eax
	leal	15(%rax), %edi
	leal	14(%rax), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	movq	%rax, %rsi
	imulq	$936, %r13, %r12
	leaq	rxds(%rip), %rax
	addq	%rax, %r12
	movl	$0, %ebx
	movslq	%r14d, %rbp
	imulq	$936, %rbp, %rax
	leaq	rxds(%rip), %rcx
	addq	%rcx, %rax
	movq	%r13, 24(%rsp)
	movq	%r15, 32(%rsp)
	movl	%edi, %r13d
	movl	%r14d, 44(%rsp)
	movq	%rsi, %r14
	movq	%rax, %r15
	jmp	.L554
.L552:
	movl	%ebx, %edx
	sarl	%edx
	movslq	%edx, %rdx
	imulq	$234, %rbp, %rcx
	leaq	96(%rdx,%rcx), %rdx
	leaq	rxds(%rip), %rdi
	movl	(%rdi,%rdx,4), %edi
.L553:
	movslq	%edi, %rdi
	imulq	%rax, %rdi
	addq	%r14, %rdi
	movl	%r13d, %esi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	movslq	(%r12,%rbx,4), %rax
	subq	%rdx, %rax
	movq	$-8388608, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$8388607, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movl	%eax, (%r12,%rbx,4)
.L551:
	addq	$1, %rbx
	cmpq	$32, %rbx
	je	.L623
.L554:
	leaq	0(,%rbp,8), %rax
	subq	%rbp, %rax
	leaq	rxd_configs(%rip), %rdx
	cmpl	%ebx, (%rdx,%rax,4)
	je	.L551
	movslq	784(%r15), %rax
	testb	$1, %bl
	je	.L552
	movl	%ebx, %edx
	sarl	%edx
	movslq	%edx, %rdx
	imulq	$234, %rbp, %rcx
	leaq	112(%rdx,%rcx), %rdx
	leaq	rxds(%rip), %rdi
	movl	(%rdi,%rdx,4), %edi
	jmp	.L553
.L623:
	movq	24(%rsp), %r13
	movq	32(%rsp), %r15
	movl	44(%rsp), %r14d
	jmp	.L550
.L622:
	movslq	%r14d, %rax
	leaq	0(,%rax,8), %rdx
	subq	%rax, %rdx
	leaq	rxd_configs(%rip), %rcx
	movl	12(%rcx,%rdx,4), %esi
	leaq	rxds(%rip), %rbx
	imulq	$936, %rax, %rax
	movslq	784(%rbx,%rax), %rax
	salq	$5, %rax
	leal	-1(%rsi), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	leaq	(%rax,%rdx), %rdi
	call	mz_model_asr64@PLT
	movq	%rax, %rdi
	imulq	$936, %r13, %rax
	leaq	128(%rbx,%rax), %rdx
	leaq	384(%rbx), %rsi
	addq	%rax, %rsi
.L557:
	movslq	(%rdx), %rcx
	cmpl	$16384, 388(%rdx)
	sete	%al
	movzbl	%al, %eax
	leal	-1(%rax,%rax), %eax
	cltq
	imulq	%rdi, %rax
	addq	%rcx, %rax
	movq	$-8388608, %rcx
	cmpq	%rcx, %rax
	cmovl	%rcx, %rax
	movl	$8388607, %ecx
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	movl	%eax, (%rdx)
	addq	$4, %rdx
	cmpq	%rsi, %rdx
	jne	.L557
	jmp	.L555
.L625:
	movl	4(%r10), %ecx
	jmp	.L559
.L560:
	sarl	%eax
	cltq
	leaq	96(%rax,%rsi), %rax
	movl	(%r9,%rax,4), %eax
.L561:
	cltq
	imulq	%rcx, %rax
	addq	%rax, %rdi
	addq	$1, %rdx
	cmpq	$32, %rdx
	je	.L624
.L562:
	movl	%edx, %eax
	cmpl	%edx, %r8d
	je	.L625
	movl	(%rbx,%rdx,4), %ecx
.L559:
	movslq	%ecx, %rcx
	testb	$1, %al
	je	.L560
	sarl	%eax
	cltq
	leaq	112(%rax,%rsi), %rax
	movl	(%r9,%rax,4), %eax
	jmp	.L561
.L624:
	addq	$1048576, %rdi
	movl	$21, %esi
	call	mz_model_asr64@PLT
	movq	$-524288, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$524287, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movq	8(%rsp), %rsi
	movl	%eax, (%rsi)
	cmpl	$5, (%rsp)
	je	.L626
	movl	(%rsp), %edi
	cmpl	$7, %edi
	je	.L565
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 856(%rdx,%rax)
	je	.L566
	leal	-5(%rdi), %eax
	cmpl	$1, %eax
	jbe	.L565
.L566:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 796(%rdx,%rax)
	jne	.L627
.L567:
	leaq	rxds(%rip), %rax
	leaq	128(%rax,%rbp), %rdx
	leaq	384(%rax), %rdi
	addq	%rbp, %rdi
	movl	$0, %esi
.L568:
	cmpl	$16384, 384(%rdx)
	sete	%al
	movzbl	%al, %eax
	leal	-1(%rax,%rax), %eax
	movslq	(%rdx), %rcx
	cltq
	imulq	%rcx, %rax
	addq	%rax, %rsi
	addq	$4, %rdx
	cmpq	%rdi, %rdx
	jne	.L568
	leaq	64(%rsi), %rdi
	movl	$7, %esi
	call	mz_model_asr64@PLT
	movq	%rax, %rdx
	movq	8(%rsp), %rax
	movslq	(%rax), %rax
	subq	%rdx, %rax
	movq	$-524288, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$524287, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movq	128(%rsp), %rsi
	movl	%eax, (%rsi)
	cltd
	andl	$-32768, %edx
	addl	$16384, %edx
	movq	136(%rsp), %rax
	movl	%edx, (%rax)
	movslq	(%rsi), %rax
	movslq	%edx, %rdx
	subq	%rdx, %rax
	movq	$-32768, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movl	$32767, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movl	$0, 8(%rsp)
	jmp	.L569
.L626:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$5, 772(%rdx,%rax)
	jne	.L628
.L564:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 856(%rdx,%rax)
	je	.L566
.L565:
	movq	8(%rsp), %rax
	movl	(%rax), %edi
	movq	128(%rsp), %rax
	movl	%edi, (%rax)
	movl	$15, %esi
	movl	4(%rsp), %eax
	subl	%eax, %esi
	movl	$1, %r12d
	movl	%esi, %ecx
	salq	%cl, %r12
	movslq	%edi, %rdi
	call	mz_model_asr64@PLT
	imull	%r12d, %eax
	movq	%r12, %rdx
	shrq	$63, %rdx
	addq	%r12, %rdx
	sarq	%rdx
	addl	%eax, %edx
	movq	136(%rsp), %rax
	movl	%edx, (%rax)
	movq	128(%rsp), %rax
	movl	(%rax), %eax
	subl	%edx, %eax
	movl	$1, 8(%rsp)
.L569:
	movq	144(%rsp), %rsi
	movl	%eax, (%rsi)
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %r12
	addq	%rax, %r12
	movl	776(%r12), %ecx
	movq	136(%rsp), %rax
	movl	(%rax), %edx
	movq	128(%rsp), %rax
	movl	(%rax), %esi
	movl	780(%r12), %edi
	call	mz_model_rx_detector@PLT
	movl	%eax, 808(%r12)
	movl	(%rsp), %edi
	cmpl	$1, %edi
	jbe	.L611
	cmpl	$8, %edi
	je	.L611
	cmpl	$2, (%rsp)
	je	.L574
	cmpl	$0, 16(%rsp)
	jne	.L574
	movslq	%r14d, %rdx
	leaq	0(,%rdx,8), %rcx
	subq	%rdx, %rcx
	movl	$0, %edx
	leaq	rxd_configs(%rip), %rsi
	cmpl	$0, 24(%rsi,%rcx,4)
	je	.L575
	movslq	%eax, %rdx
	movslq	%r14d, %rsi
	leaq	0(,%rsi,8), %rcx
	subq	%rsi, %rcx
	leaq	rxd_configs(%rip), %rdi
	movl	20(%rdi,%rcx,4), %ecx
	salq	%cl, %rdx
	imulq	$936, %rsi, %rsi
	leaq	rxds(%rip), %rcx
	movslq	804(%rcx,%rsi), %rcx
	addq	%rcx, %rdx
	movq	$-2147483648, %rcx
	cmpq	%rcx, %rdx
	cmovl	%rcx, %rdx
	movl	$2147483647, %ecx
	cmpq	%rcx, %rdx
	cmovg	%rcx, %rdx
.L575:
	movslq	%r14d, %rdi
	imulq	$936, %rdi, %rcx
	leaq	rxds(%rip), %rsi
	addq	%rcx, %rsi
	movl	%edx, 804(%rsi)
	leaq	0(,%rdi,8), %rcx
	subq	%rdi, %rcx
	leaq	rxd_configs(%rip), %rdi
	movl	16(%rdi,%rcx,4), %ecx
	movl	$1, %edi
	salq	%cl, %rdi
	imull	%edi, %eax
	addl	800(%rsi), %eax
	addl	%edx, %eax
	movl	%eax, 800(%rsi)
.L574:
	cmpl	$0, 8(%rsp)
	jne	.L576
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 872(%rax)
	movl	$0, 796(%rax)
	movl	$0, 868(%rax)
.L577:
	movslq	%r14d, %rax
	imulq	$1872, %rax, %rax
	leaq	pairs(%rip), %rdx
	cmpl	$1, (%rdx,%rax)
	sete	%cl
	movzbl	%cl, %ecx
	movq	136(%rsp), %rax
	cmpl	$16384, (%rax)
	sete	%dil
	movzbl	%dil, %edi
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	addq	%rax, %rdx
	movl	812(%rdx), %eax
	movl	%eax, %esi
	shrl	$14, %esi
	andl	$1, %esi
	xorl	%edi, %esi
	leal	10(%rcx,%rcx,2), %ecx
	movl	%eax, %r11d
	shrl	%cl, %r11d
	movl	%r11d, %ecx
	andl	$1, %ecx
	xorl	%ecx, %esi
	addl	%eax, %eax
	orl	%edi, %eax
	andl	$32767, %eax
	movl	%eax, 812(%rdx)
	movl	820(%rdx), %eax
	addl	%eax, %eax
	orl	%esi, %eax
	movl	%eax, 820(%rdx)
	cmpl	$0, 796(%rdx)
	jne	.L581
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rcx
	cmpl	$0, 856(%rcx,%rdx)
	jne	.L581
	movl	(%rsp), %edi
	leal	-5(%rdi), %edx
	cmpl	$1, %edx
	jbe	.L629
.L581:
	movl	(%rsp), %eax
	leal	-3(%rax), %ecx
	movl	$0, %edx
	cmpl	$4, %ecx
	jbe	.L602
.L597:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rsi
	movl	%edx, 788(%rsi,%rax)
	movl	$0, %edx
	cmpl	$1, %ecx
	ja	.L598
	movl	16(%rsp), %eax
	orl	8(%rsp), %eax
	sete	%dl
	movzbl	%dl, %edx
.L598:
	leaq	rxds(%rip), %rax
	movslq	%r14d, %r13
	imulq	$936, %r13, %r12
	addq	%rax, %r12
	movl	%edx, 792(%r12)
	movq	144(%rsp), %rdi
	movl	(%rdi), %edx
	movl	%edx, 784(%r12)
	movq	128(%rsp), %rsi
	movl	(%rsi), %edx
	movl	%edx, 776(%r12)
	movq	136(%rsp), %rdi
	movl	(%rdi), %edx
	movl	%edx, 780(%r12)
	movl	(%rsp), %esi
	movl	%esi, 772(%r12)
	leaq	512(%rax,%rbp), %rsi
	leaq	516(%rax,%rbp), %rdi
	movl	$256, %edx
	call	memmove@PLT
	movq	136(%rsp), %rax
	movl	(%rax), %eax
	movl	%eax, 512(%r12)
	leaq	0(,%r13,8), %rax
	subq	%r13, %rax
	leaq	rxd_configs(%rip), %rdx
	movl	(%rdx,%rax,4), %ecx
	movl	$0, %eax
	leaq	0(,%r13,8), %rdx
	subq	%r13, %rdx
	leaq	rxd_configs(%rip), %rsi
	leaq	(%rsi,%rdx,4), %rsi
	jmp	.L601
.L628:
	movq	%rax, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 816(%rax)
	movl	$0, 824(%rax)
	movl	$0, 848(%rax)
	movl	$0, 852(%rax)
	movl	$0, 856(%rax)
	movl	$0, 860(%rax)
	movl	$0, 864(%rax)
	jmp	.L564
.L627:
	movl	%r14d, %edi
	call	mz_model_vit_reset@PLT
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	movl	$0, 872(%rdx,%rax)
	jmp	.L567
.L611:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 800(%rax)
	movl	$0, 804(%rax)
	jmp	.L574
.L576:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 872(%rdx,%rax)
	je	.L578
	movq	%rax, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$1, 896(%rax)
	movl	876(%rax), %edx
	movl	%edx, 900(%rax)
	movl	880(%rax), %edx
	movl	%edx, 904(%rax)
.L578:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 872(%rax)
	cmpl	$0, 796(%rax)
	sete	%cl
	movzbl	%cl, %ecx
	movq	128(%rsp), %rax
	movl	(%rax), %esi
	jne	.L579
	movq	%rdx, %rax
	leaq	rxds(%rip), %rdx
	movl	$0, 868(%rdx,%rax)
.L579:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rdx
	leaq	rxds(%rip), %r12
	addq	%rdx, %r12
	movl	868(%r12), %edi
	movq	%rdi, 888(%r12)
	imulq	$1872, %rax, %rax
	leaq	pairs(%rip), %rdx
	cmpl	$1, (%rdx,%rax)
	sete	%r8b
	movzbl	%r8b, %r8d
	subq	$8, %rsp
	.cfi_def_cfa_offset 136
	leaq	68(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 144
	leaq	72(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 152
	leaq	76(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 160
	leaq	80(%rsp), %r9
	movl	36(%rsp), %edx
	movl	%r14d, %edi
	call	mz_model_vit_symbol@PLT
	movl	$1, 908(%r12)
	movl	92(%rsp), %eax
	movl	%eax, 912(%r12)
	movl	80(%rsp), %eax
	movl	%eax, 872(%r12)
	movl	84(%rsp), %eax
	movl	%eax, 876(%r12)
	movl	88(%rsp), %eax
	movl	%eax, 880(%r12)
	addl	$1, 868(%r12)
	movl	$1, 796(%r12)
	addq	$32, %rsp
	.cfi_def_cfa_offset 128
	jmp	.L577
.L629:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	movl	816(%rcx,%rdx), %edx
	cmpl	$1, %edx
	je	.L582
	cmpl	$2, %edx
	je	.L583
	leal	-3(%rdi), %ecx
	testl	%edx, %edx
	jne	.L602
	cmpl	$449838109, %eax
	je	.L630
.L585:
	movl	(%rsp), %eax
	leal	-3(%rax), %ecx
.L602:
	cmpl	$0, 40(%rsp)
	setne	%al
	cmpl	$0, 16(%rsp)
	sete	%dl
	movzbl	%dl, %edx
	andl	%eax, %edx
	jmp	.L597
.L630:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$1, 816(%rax)
	movl	$0, 824(%rax)
	movl	$0, 828(%rax)
	movl	$65535, 832(%rax)
	movl	$0, 836(%rax)
	movl	$0, 840(%rax)
	jmp	.L585
.L582:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	movl	824(%rdx,%rax), %eax
	cmpl	$7, %eax
	jle	.L631
	cmpl	$1031, %eax
	jle	.L632
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	addq	%rax, %rdx
	movl	836(%rdx), %eax
	addl	%eax, %eax
	orl	%esi, %eax
	andl	$65535, %eax
	movl	%eax, 836(%rdx)
.L587:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	addq	%rax, %rdx
	movl	824(%rdx), %eax
	addl	$1, %eax
	movl	%eax, 824(%rdx)
	cmpl	$1048, %eax
	jne	.L585
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	828(%rax), %esi
	movl	836(%rax), %edi
	cmpl	%edi, 832(%rax)
	je	.L633
.L589:
	leaq	rxds(%rip), %rdx
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	orl	$2, 928(%rdx,%rax)
.L592:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$2, 816(%rax)
	movl	$0, 824(%rax)
	movl	$0, 844(%rax)
	jmp	.L585
.L631:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	movq	%rdx, %r12
	addq	%rax, %r12
	movl	828(%r12), %eax
	addl	%eax, %eax
	orl	%esi, %eax
	movl	%eax, 828(%r12)
	movl	832(%r12), %edi
	call	mz_model_crc16_bit@PLT
	movl	%eax, 832(%r12)
	jmp	.L587
.L632:
	leal	-8(%rax), %r13d
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %r12
	addq	%rax, %r12
	movl	840(%r12), %eax
	addl	%eax, %eax
	orl	%esi, %eax
	andl	$65535, %eax
	movl	%eax, 840(%r12)
	movl	832(%r12), %edi
	call	mz_model_crc16_bit@PLT
	movl	%eax, 832(%r12)
	movl	%r13d, %edx
	sarl	$31, %edx
	shrl	$28, %edx
	leal	0(%r13,%rdx), %eax
	andl	$15, %eax
	subl	%edx, %eax
	cmpl	$15, %eax
	jne	.L587
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 848(%rdx,%rax)
	jne	.L587
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	movq	%rdx, %r12
	addq	%rax, %r12
	movl	$1, 916(%r12)
	movl	$16, %ecx
	movl	%r13d, %eax
	cltd
	idivl	%ecx
	addl	$1, %eax
	movl	%eax, 920(%r12)
	movl	840(%r12), %edi
	call	mz_model_sext16@PLT
	movl	%eax, 924(%r12)
	jmp	.L587
.L633:
	movl	%esi, %ecx
	shrl	$5, %ecx
	andl	$7, %ecx
	leal	-3(%rcx), %eax
	cmpl	$3, %eax
	ja	.L589
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	928(%rax), %edx
	movl	%edx, %edi
	orl	$1, %edi
	movl	%edi, 928(%rax)
	cmpl	$0, 848(%rax)
	je	.L590
.L591:
	testb	$16, %sil
	je	.L592
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	movl	$1, 852(%rdx,%rax)
	jmp	.L592
.L590:
	movslq	%r14d, %rdi
	imulq	$936, %rdi, %rdi
	leaq	rxds(%rip), %rax
	addq	%rdi, %rax
	movl	$1, 848(%rax)
	movl	$1, 860(%rax)
	movl	%ecx, 864(%rax)
	orl	$5, %edx
	movl	%edx, 928(%rax)
	jmp	.L591
.L583:
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rcx
	movl	824(%rcx,%rdx), %edx
	cmpl	$127, %edx
	jg	.L593
	movq	%rcx, %rdi
	movslq	%r14d, %rcx
	imulq	$936, %rcx, %rcx
	addl	%esi, 844(%rdi,%rcx)
.L593:
	addl	$1, %edx
	movslq	%r14d, %rcx
	imulq	$936, %rcx, %rcx
	leaq	rxds(%rip), %rsi
	movl	%edx, 824(%rsi,%rcx)
	cmpl	$449838109, %eax
	jne	.L594
	cmpl	$32, %edx
	je	.L634
.L594:
	cmpl	$128, %edx
	je	.L635
	cmpl	$1080, %edx
	jne	.L585
	movslq	%r14d, %rdx
	imulq	$936, %rdx, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 824(%rax)
	movl	$0, 844(%rax)
	jmp	.L585
.L634:
	movq	%rsi, %rax
	addq	%rcx, %rax
	movl	$1, 816(%rax)
	movl	$0, 824(%rax)
	movl	$0, 828(%rax)
	movl	$65535, 832(%rax)
	movl	$0, 836(%rax)
	movl	$0, 840(%rax)
	jmp	.L585
.L635:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$111, 844(%rdx,%rax)
	jle	.L596
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	movl	$1, 856(%rdx,%rax)
	jmp	.L585
.L596:
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	cmpl	$0, 860(%rdx,%rax)
	jne	.L585
	movslq	%r14d, %rax
	imulq	$936, %rax, %rax
	movl	$0, 816(%rdx,%rax)
	jmp	.L585
.L599:
	movl	(%rbx,%rax,4), %edx
.L600:
	movl	%edx, 15360(%r15,%rax,4)
	addq	$1, %rax
	cmpq	$32, %rax
	je	.L636
.L601:
	cmpl	%eax, %ecx
	jne	.L599
	movl	4(%rsi), %edx
	jmp	.L600
.L636:
	movq	144(%rsp), %rax
	movl	(%rax), %esi
	movq	%r15, %rdi
	call	echo_decision
	movslq	%r14d, %rax
	imulq	$15696, %rax, %rcx
	leaq	echoes(%rip), %rdx
	addq	%rcx, %rdx
	movl	15644(%rdx), %ecx
	movq	152(%rsp), %rbx
	movl	%ecx, (%rbx)
	movl	15648(%rdx), %edx
	movq	160(%rsp), %rbx
	movl	%edx, (%rbx)
	imulq	$936, %rax, %rdx
	leaq	rxds(%rip), %rax
	addq	%rdx, %rax
	movl	800(%rax), %edx
	movq	168(%rsp), %rbx
	movl	%edx, (%rbx)
	movl	804(%rax), %eax
	movq	176(%rsp), %rbx
	movl	%eax, (%rbx)
	movq	184(%rsp), %rax
	movl	8(%rsp), %ebx
	movl	%ebx, (%rax)
.L545:
	addq	$72, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE124:
	.size	mz_model_rxd_symbol, .-mz_model_rxd_symbol
	.section	.rodata.str1.8
	.align 8
.LC81:
	.string	"mz_model_rxd_set_ffe: bad pair"
	.align 8
.LC82:
	.string	"mz_model_rxd_set_ffe: reference tap not 0 to 31"
	.align 8
.LC83:
	.string	"mz_model_rxd_set_ffe: value not 24 bits"
	.align 8
.LC84:
	.string	"mz_model_rxd_set_ffe: mu shift not 2 to 24"
	.text
	.globl	mz_model_rxd_set_ffe
	.type	mz_model_rxd_set_ffe, @function
mz_model_rxd_set_ffe:
.LFB125:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%edx, %r12d
	movl	%ecx, %r13d
	leaq	.LC81(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L637
	movl	$31, %r8d
	movl	$0, %ecx
	movl	%ebp, %edx
	leaq	.LC82(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L640
.L637:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L640:
	.cfi_restore_state
	movl	$8388607, %r8d
	movl	$-8388608, %ecx
	movl	%r12d, %edx
	leaq	.LC83(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L637
	movl	$24, %r8d
	movl	$2, %ecx
	movl	%r13d, %edx
	leaq	.LC84(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L637
	leaq	rxd_configs(%rip), %rdx
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	movq	%rax, %rcx
	subq	%rbx, %rcx
	movl	%ebp, (%rdx,%rcx,4)
	movq	%rax, %rcx
	subq	%rbx, %rcx
	movl	%r12d, 4(%rdx,%rcx,4)
	movl	%r13d, 8(%rdx,%rcx,4)
	jmp	.L637
	.cfi_endproc
.LFE125:
	.size	mz_model_rxd_set_ffe, .-mz_model_rxd_set_ffe
	.section	.rodata.str1.8
	.align 8
.LC85:
	.string	"mz_model_rxd_set_dfe: bad pair"
	.align 8
.LC86:
	.string	"mz_model_rxd_set_dfe: mu shift not 6 to 20"
	.text
	.globl	mz_model_rxd_set_dfe
	.type	mz_model_rxd_set_dfe, @function
mz_model_rxd_set_dfe:
.LFB126:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC85(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L641
	movl	$20, %r8d
	movl	$6, %ecx
	movl	%ebp, %edx
	leaq	.LC86(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L641
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	subq	%rbx, %rax
	leaq	rxd_configs(%rip), %rdx
	movl	%ebp, 12(%rdx,%rax,4)
.L641:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE126:
	.size	mz_model_rxd_set_dfe, .-mz_model_rxd_set_dfe
	.section	.rodata.str1.8
	.align 8
.LC87:
	.string	"mz_model_rxd_set_timing: bad pair"
	.align 8
.LC88:
	.string	"mz_model_rxd_set_timing: KP not 0 to 16"
	.align 8
.LC89:
	.string	"mz_model_rxd_set_timing: KI not 0 to 16"
	.align 8
.LC90:
	.string	"mz_model_rxd_set_timing: I_EN not 0 or 1"
	.text
	.globl	mz_model_rxd_set_timing
	.type	mz_model_rxd_set_timing, @function
mz_model_rxd_set_timing:
.LFB127:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%edx, %r12d
	movl	%ecx, %r13d
	leaq	.LC87(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L644
	movl	$16, %r8d
	movl	$0, %ecx
	movl	%ebp, %edx
	leaq	.LC88(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L647
.L644:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L647:
	.cfi_restore_state
	movl	$16, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC89(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L644
	movl	$1, %r8d
	movl	$0, %ecx
	movl	%r13d, %edx
	leaq	.LC90(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L644
	leaq	rxd_configs(%rip), %rdx
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	movq	%rax, %rcx
	subq	%rbx, %rcx
	movl	%ebp, 16(%rdx,%rcx,4)
	movq	%rax, %rcx
	subq	%rbx, %rcx
	movl	%r12d, 20(%rdx,%rcx,4)
	movl	%r13d, 24(%rdx,%rcx,4)
	jmp	.L644
	.cfi_endproc
.LFE127:
	.size	mz_model_rxd_set_timing, .-mz_model_rxd_set_timing
	.section	.rodata.str1.8
	.align 8
.LC91:
	.string	"mz_model_rxd_data_index: bad pair"
	.text
	.globl	mz_model_rxd_data_index
	.type	mz_model_rxd_data_index, @function
mz_model_rxd_data_index:
.LFB128:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC91(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L651
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	leaq	rxds(%rip), %rax
	movq	888(%rax,%rbx), %rax
	cmpq	$2147483647, %rax
	jle	.L648
	movabsq	$-4294967296, %rdx
	addq	%rdx, %rax
.L648:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L651:
	.cfi_restore_state
	movl	$-1, %eax
	jmp	.L648
	.cfi_endproc
.LFE128:
	.size	mz_model_rxd_data_index, .-mz_model_rxd_data_index
	.section	.rodata.str1.1
.LC92:
	.string	"mz_model_rxd_beat: bad pair"
	.text
	.globl	mz_model_rxd_beat
	.type	mz_model_rxd_beat, @function
mz_model_rxd_beat:
.LFB129:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movq	%rsi, %r12
	movq	%rdx, %rbp
	movl	$0, (%rsi)
	movl	$0, (%rdx)
	leaq	.LC92(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L655
	movslq	%ebx, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	movl	896(%rdx,%rax), %eax
	testl	%eax, %eax
	je	.L653
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	movq	%rdx, %rax
	addq	%rbx, %rax
	movl	900(%rax), %edx
	movl	%edx, (%r12)
	movl	904(%rax), %eax
	movl	%eax, 0(%rbp)
	movl	$1, %eax
.L653:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L655:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L653
	.cfi_endproc
.LFE129:
	.size	mz_model_rxd_beat, .-mz_model_rxd_beat
	.section	.rodata.str1.1
.LC93:
	.string	"mz_model_rxd_growth: bad pair"
	.text
	.globl	mz_model_rxd_growth
	.type	mz_model_rxd_growth, @function
mz_model_rxd_growth:
.LFB130:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movq	%rsi, %rbp
	movl	$0, (%rsi)
	leaq	.LC93(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L659
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	leaq	rxds(%rip), %rax
	addq	%rbx, %rax
	movl	912(%rax), %edx
	movl	%edx, 0(%rbp)
	movl	908(%rax), %eax
.L657:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L659:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L657
	.cfi_endproc
.LFE130:
	.size	mz_model_rxd_growth, .-mz_model_rxd_growth
	.section	.rodata.str1.1
.LC94:
	.string	"mz_model_rxd_pre_wr: bad pair"
	.text
	.globl	mz_model_rxd_pre_wr
	.type	mz_model_rxd_pre_wr, @function
mz_model_rxd_pre_wr:
.LFB131:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movq	%rsi, %r12
	movq	%rdx, %rbp
	movl	$0, (%rsi)
	movl	$0, (%rdx)
	leaq	.LC94(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L663
	movslq	%ebx, %rax
	imulq	$936, %rax, %rax
	leaq	rxds(%rip), %rdx
	movl	916(%rdx,%rax), %eax
	testl	%eax, %eax
	je	.L661
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	movq	%rdx, %rax
	addq	%rbx, %rax
	movl	920(%rax), %edx
	movl	%edx, (%r12)
	movl	924(%rax), %eax
	movl	%eax, 0(%rbp)
	movl	$1, %eax
.L661:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L663:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L661
	.cfi_endproc
.LFE131:
	.size	mz_model_rxd_pre_wr, .-mz_model_rxd_pre_wr
	.section	.rodata.str1.1
.LC95:
	.string	"mz_model_rxd_events: bad pair"
	.text
	.globl	mz_model_rxd_events
	.type	mz_model_rxd_events, @function
mz_model_rxd_events:
.LFB132:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC95(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L667
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	leaq	rxds(%rip), %rax
	movl	928(%rax,%rbx), %eax
.L665:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L667:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L665
	.cfi_endproc
.LFE132:
	.size	mz_model_rxd_events, .-mz_model_rxd_events
	.section	.rodata.str1.8
	.align 8
.LC96:
	.string	"mz_model_rxd_export_status: bad pair"
	.text
	.globl	mz_model_rxd_export_status
	.type	mz_model_rxd_export_status, @function
mz_model_rxd_export_status:
.LFB133:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC96(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L671
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	leaq	rxds(%rip), %rdx
	addq	%rbx, %rdx
	movl	852(%rdx), %eax
	addl	%eax, %eax
	movl	856(%rdx), %esi
	leal	0(,%rsi,4), %ecx
	orl	%ecx, %eax
	orl	848(%rdx), %eax
	movl	860(%rdx), %ecx
	sall	$4, %ecx
	orl	%ecx, %eax
	movl	864(%rdx), %ecx
	sall	$8, %ecx
	orl	%ecx, %eax
	movl	816(%rdx), %edx
	sall	$5, %edx
	orl	%edx, %eax
.L669:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L671:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L669
	.cfi_endproc
.LFE133:
	.size	mz_model_rxd_export_status, .-mz_model_rxd_export_status
	.section	.rodata.str1.8
	.align 8
.LC97:
	.string	"mz_model_rxd_detector: bad pair"
	.text
	.globl	mz_model_rxd_detector
	.type	mz_model_rxd_detector, @function
mz_model_rxd_detector:
.LFB134:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC97(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L675
	movslq	%ebx, %rbx
	imulq	$936, %rbx, %rbx
	leaq	rxds(%rip), %rax
	movl	808(%rax,%rbx), %eax
.L673:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L675:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L673
	.cfi_endproc
.LFE134:
	.size	mz_model_rxd_detector, .-mz_model_rxd_detector
	.section	.rodata.str1.1
.LC98:
	.string	"mz_model_rxd_ffe: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC99:
	.string	"mz_model_rxd_ffe: tap not 0 to 31"
	.text
	.globl	mz_model_rxd_ffe
	.type	mz_model_rxd_ffe, @function
mz_model_rxd_ffe:
.LFB135:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC98(%rip), %rsi
	call	pair_get
	movq	%rax, %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L677
	movl	$31, %r8d
	movl	$0, %ecx
	movl	%ebp, %edx
	leaq	.LC99(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L677
	movslq	%ebx, %rdx
	leaq	0(,%rdx,8), %rax
	subq	%rdx, %rax
	leaq	rxd_configs(%rip), %rdx
	cmpl	(%rdx,%rax,4), %ebp
	je	.L682
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	imulq	$234, %rbx, %rbx
	addq	%rbp, %rbx
	leaq	rxds(%rip), %rax
	movl	(%rax,%rbx,4), %eax
.L677:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L682:
	.cfi_restore_state
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	subq	%rbx, %rax
	movl	4(%rdx,%rax,4), %eax
	jmp	.L677
	.cfi_endproc
.LFE135:
	.size	mz_model_rxd_ffe, .-mz_model_rxd_ffe
	.section	.rodata.str1.1
.LC100:
	.string	"mz_model_rxd_dfe: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC101:
	.string	"mz_model_rxd_dfe: tap not 1 to 64"
	.text
	.globl	mz_model_rxd_dfe
	.type	mz_model_rxd_dfe, @function
mz_model_rxd_dfe:
.LFB136:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC100(%rip), %rsi
	call	pair_get
	movq	%rax, %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L683
	movl	$64, %r8d
	movl	$1, %ecx
	movl	%ebp, %edx
	leaq	.LC101(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L683
	subl	$1, %ebp
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	imulq	$234, %rbx, %rbx
	leaq	32(%rbp,%rbx), %rdx
	leaq	rxds(%rip), %rax
	movl	(%rax,%rdx,4), %eax
.L683:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE136:
	.size	mz_model_rxd_dfe, .-mz_model_rxd_dfe
	.section	.rodata.str1.8
	.align 8
.LC102:
	.string	"mz_model_rxd_write_ffe: bad pair"
	.align 8
.LC103:
	.string	"mz_model_rxd_write_ffe: tap not 0 to 31"
	.text
	.globl	mz_model_rxd_write_ffe
	.type	mz_model_rxd_write_ffe, @function
mz_model_rxd_write_ffe:
.LFB137:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %r12d
	movl	%edx, %ebp
	leaq	.LC102(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L687
	movl	$31, %r8d
	movl	$0, %ecx
	movl	%r12d, %edx
	leaq	.LC103(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L687
	movslq	%r12d, %r12
	movslq	%ebx, %rbx
	imulq	$234, %rbx, %rbx
	addq	%r12, %rbx
	sall	$8, %ebp
	sarl	$8, %ebp
	leaq	rxds(%rip), %rax
	movl	%ebp, (%rax,%rbx,4)
.L687:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE137:
	.size	mz_model_rxd_write_ffe, .-mz_model_rxd_write_ffe
	.section	.rodata.str1.8
	.align 8
.LC104:
	.string	"mz_model_rxd_write_dfe: bad pair"
	.align 8
.LC105:
	.string	"mz_model_rxd_write_dfe: tap not 1 to 64"
	.text
	.globl	mz_model_rxd_write_dfe
	.type	mz_model_rxd_write_dfe, @function
mz_model_rxd_write_dfe:
.LFB138:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%edx, %r12d
	leaq	.LC104(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L690
	movl	$64, %r8d
	movl	$1, %ecx
	movl	%ebp, %edx
	leaq	.LC105(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	je	.L690
	subl	$1, %ebp
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	imulq	$234, %rbx, %rbx
	leaq	32(%rbp,%rbx), %rdx
	sall	$8, %r12d
	sarl	$8, %r12d
	leaq	rxds(%rip), %rax
	movl	%r12d, (%rax,%rdx,4)
.L690:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE138:
	.size	mz_model_rxd_write_dfe, .-mz_model_rxd_write_dfe
	.section	.rodata.str1.8
	.align 8
.LC106:
	.string	"mz_model_rxd_export_tap: bad pair"
	.align 8
.LC107:
	.string	"mz_model_rxd_export_tap: tap not 1 to 64"
	.text
	.globl	mz_model_rxd_export_tap
	.type	mz_model_rxd_export_tap, @function
mz_model_rxd_export_tap:
.LFB139:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	leaq	.LC106(%rip), %rsi
	call	pair_get
	movq	%rax, %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L693
	movl	$64, %r8d
	movl	$1, %ecx
	movl	%ebp, %edx
	leaq	.LC107(%rip), %rsi
	movl	%ebx, %edi
	call	range_checked
	testl	%eax, %eax
	jne	.L697
.L693:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L697:
	.cfi_restore_state
	subl	$1, %ebp
	movslq	%ebp, %rbp
	movslq	%ebx, %rbx
	imulq	$234, %rbx, %rbx
	leaq	32(%rbp,%rbx), %rdx
	leaq	rxds(%rip), %rax
	movslq	(%rax,%rdx,4), %rdi
	subq	$-128, %rdi
	movl	$8, %esi
	call	mz_model_asr64@PLT
	movq	%rax, %rdi
	call	mz_model_sat16@PLT
	jmp	.L693
	.cfi_endproc
.LFE139:
	.size	mz_model_rxd_export_tap, .-mz_model_rxd_export_tap
	.section	.rodata.str1.8
	.align 8
.LC108:
	.string	"mz_model_float_reset: bad pair"
	.text
	.globl	mz_model_float_reset
	.type	mz_model_float_reset, @function
mz_model_float_reset:
.LFB142:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	leaq	.LC108(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L698
	movslq	%ebx, %rbx
	imulq	$17160, %rbx, %r13
	leaq	floats(%rip), %r12
	leaq	0(%r13,%r12), %rbp
	movl	$17160, %edx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	memset@PLT
	movl	$0, 15540(%rbp)
	movq	%rbx, %rax
	salq	$4, %rax
	subq	%rbx, %rax
	leaq	echo_configs(%rip), %rdx
	leaq	(%rdx,%rax,4), %rax
	movdqu	(%rax), %xmm1
	movups	%xmm1, 0(%rbp)
	movdqu	16(%rax), %xmm2
	movups	%xmm2, 16(%rbp)
	movdqu	32(%rax), %xmm3
	movups	%xmm3, 32(%rbp)
	movdqu	44(%rax), %xmm4
	movups	%xmm4, 44(%rbp)
	leaq	48(%r12), %rax
	addq	%r13, %rax
	leaq	0(,%rbx,8), %rdx
	subq	%rbx, %rdx
	leaq	rxd_configs(%rip), %rcx
	leaq	(%rcx,%rdx,4), %rdx
	movdqu	(%rdx), %xmm5
	movups	%xmm5, 12(%rax)
	movdqu	12(%rdx), %xmm6
	movups	%xmm6, 24(%rax)
	movslq	60(%rbp), %rax
	imulq	$2145, %rbx, %rbx
	leaq	1944(%rax,%rbx), %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdl	64(%rbp), %xmm0
	movsd	%xmm0, (%r12,%rax,8)
.L698:
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE142:
	.size	mz_model_float_reset, .-mz_model_float_reset
	.section	.rodata.str1.8
	.align 8
.LC109:
	.string	"mz_model_float_config: bad pair"
	.text
	.globl	mz_model_float_config
	.type	mz_model_float_config, @function
mz_model_float_config:
.LFB143:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC109(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L701
	movslq	%ebx, %rdi
	imulq	$17160, %rdi, %rcx
	leaq	floats(%rip), %rax
	addq	%rcx, %rax
	movq	%rdi, %rdx
	salq	$4, %rdx
	subq	%rdi, %rdx
	leaq	echo_configs(%rip), %rsi
	leaq	(%rsi,%rdx,4), %rdx
	movdqu	(%rdx), %xmm0
	movups	%xmm0, (%rax)
	movdqu	16(%rdx), %xmm1
	movups	%xmm1, 16(%rax)
	movdqu	32(%rdx), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	44(%rdx), %xmm3
	movups	%xmm3, 44(%rax)
	leaq	48+floats(%rip), %rax
	addq	%rcx, %rax
	leaq	0(,%rdi,8), %rdx
	subq	%rdi, %rdx
	leaq	rxd_configs(%rip), %rcx
	leaq	(%rcx,%rdx,4), %rdx
	movdqu	(%rdx), %xmm4
	movups	%xmm4, 12(%rax)
	movdqu	12(%rdx), %xmm5
	movups	%xmm5, 24(%rax)
.L701:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE143:
	.size	mz_model_float_config, .-mz_model_float_config
	.section	.rodata.str1.8
	.align 8
.LC115:
	.string	"mz_model_float_symbol: bad pair"
	.align 8
.LC116:
	.string	"mz_model_float_symbol: rx_bits not 3 to 6"
	.text
	.globl	mz_model_float_symbol
	.type	mz_model_float_symbol, @function
mz_model_float_symbol:
.LFB148:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movl	%edi, %ebp
	movl	%esi, %r13d
	movl	%edx, 8(%rsp)
	movl	%ecx, 20(%rsp)
	movl	%r8d, (%rsp)
	movl	%r9d, 24(%rsp)
	movq	176(%rsp), %r15
	movq	168(%rsp), %rax
	movq	$0x000000000, (%rax)
	movq	$0x000000000, (%r15)
	leaq	.LC115(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L704
	movslq	%ebp, %rax
	movq	%rax, 40(%rsp)
	imulq	$17160, %rax, %r12
	leaq	floats(%rip), %rbx
	addq	%r12, %rbx
	movl	152(%rsp), %eax
	subl	$3, %eax
	cmpl	$3, %eax
	ja	.L781
.L706:
	leaq	floats(%rip), %r14
	leaq	6240(%r14,%r12), %rax
	movq	%rax, 32(%rsp)
	leaq	6248(%r14,%r12), %rdi
	movl	$3072, %edx
	movq	%rax, %rsi
	call	memmove@PLT
	pxor	%xmm7, %xmm7
	cvtsi2sdl	24(%rsp), %xmm7
	movsd	%xmm7, 24(%rsp)
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	addq	%rax, %r14
	movsd	%xmm7, 6240(%r14)
	movl	(%rsp), %edx
	movl	8(%rsp), %esi
	movq	%rbx, %rdi
	call	float_front_end
	subsd	15488(%r14), %xmm0
	movsd	%xmm0, 8(%rsp)
	movl	15528(%r14), %eax
	cmpl	$1, %eax
	je	.L782
	testl	%eax, %eax
	jne	.L708
.L709:
	cmpl	$2, %r13d
	jne	.L783
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	cmpl	$2, 15540(%rdx,%rax)
	je	.L784
	movl	$0, 56(%rsp)
.L753:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %r14
	addq	%rax, %r14
	movq	$0, 15544(%r14)
	movsd	15464(%r14), %xmm0
	movl	56(%rsp), %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 48(%rsp)
	movsd	15480(%r14), %xmm0
	movl	56(%rsp), %edx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 15488(%r14)
	jmp	.L711
.L781:
	movl	152(%rsp), %edx
	movl	%ebp, %esi
	leaq	.LC116(%rip), %rdi
	call	model_error
	cmpl	$2, 152(%rsp)
	setg	%al
	movzbl	%al, %eax
	leal	3(%rax,%rax,2), %eax
	movl	%eax, 152(%rsp)
	jmp	.L706
.L782:
	mulsd	15504(%r14), %xmm0
	mulsd	.LC117(%rip), %xmm0
	movsd	%xmm0, 15520(%r14)
.L708:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	cmpl	$384, 15532(%rdx,%rax)
	jne	.L709
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	cmpl	$0, 15536(%rdx,%rax)
	jne	.L709
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	movl	40(%rdx,%rax), %eax
	movl	%eax, 60(%rsp)
	testl	%eax, %eax
	sete	%al
	movzbl	%al, %eax
	movl	%eax, 56(%rsp)
	cmpl	$2, %r13d
	je	.L785
.L710:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %r14
	addq	%rax, %r14
	movsd	15464(%r14), %xmm0
	movl	56(%rsp), %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 48(%rsp)
	movsd	15480(%r14), %xmm0
	movl	56(%rsp), %edx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 15488(%r14)
	cmpl	$0, 60(%rsp)
	jne	.L711
	leaq	floats(%rip), %rdx
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	addq	$1, 15544(%rdx,%rax)
.L711:
	movl	(%rsp), %edx
	movl	20(%rsp), %esi
	movq	%rbx, %rdi
	call	float_front_end
	subsd	48(%rsp), %xmm0
	movsd	%xmm0, (%rsp)
	cmpl	$0, 128(%rsp)
	je	.L712
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	movl	15532(%rdx,%rax), %eax
	movl	$383, %edx
	cmpl	%edx, %eax
	cmovg	%edx, %eax
	addl	$1, %eax
	movl	%eax, 128(%rsp)
.L712:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movl	128(%rsp), %edi
	movl	%edi, 15532(%rax)
	movsd	15496(%rax), %xmm1
	movsd	24(%rsp), %xmm0
	mulsd	%xmm0, %xmm0
	mulsd	.LC118(%rip), %xmm0
	subsd	%xmm1, %xmm0
	movl	(%rax), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	pxor	%xmm2, %xmm2
	cvtsi2sdq	%rdx, %xmm2
	divsd	%xmm2, %xmm0
	addsd	%xmm1, %xmm0
	movsd	%xmm0, 15496(%rax)
	cmpl	$2, %r13d
	je	.L786
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdl	8(%rdx,%rax), %xmm1
.L715:
	mulsd	.LC119(%rip), %xmm1
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	pxor	%xmm2, %xmm2
	cvtsi2sdl	4(%rax), %xmm2
	mulsd	.LC120(%rip), %xmm0
	addsd	%xmm0, %xmm2
	divsd	%xmm2, %xmm1
	movapd	%xmm1, %xmm0
	movsd	%xmm1, 15504(%rax)
	movsd	.LC110(%rip), %xmm1
	comisd	%xmm1, %xmm0
	ja	.L716
	movapd	%xmm0, %xmm1
.L716:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movsd	%xmm1, 15504(%rax)
	cmpl	$0, 17120(%rax)
	je	.L717
	movq	%rdx, %rax
	leaq	floats(%rip), %rdx
	movl	60(%rdx,%rax), %edi
	movl	$0, %eax
	movq	%rdx, %r9
	movslq	%ebp, %r8
	imulq	$17160, %r8, %rsi
	addq	%rdx, %rsi
	movl	$1, %r10d
	imulq	$2145, %r8, %r8
	jmp	.L721
.L785:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	cmpl	$2, 15540(%rdx,%rax)
	jne	.L753
	jmp	.L710
.L786:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movq	15544(%rax), %rdx
	movslq	28(%rax), %rcx
	cmpq	%rcx, %rdx
	jl	.L756
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rsi
	movslq	32(%rsi,%rax), %rax
	addq	%rcx, %rax
	cmpq	%rax, %rdx
	jl	.L757
	movslq	%ebp, %rcx
	imulq	$17160, %rcx, %rcx
	movslq	36(%rsi,%rcx), %rcx
	addq	%rcx, %rax
	cmpq	%rax, %rdx
	movl	$3, %eax
	cmovl	%r13d, %eax
.L714:
	movslq	%eax, %rdx
	movslq	%ebp, %rax
	imulq	$4290, %rax, %rax
	addq	%rdx, %rax
	leaq	floats(%rip), %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdl	12(%rdx,%rax,4), %xmm1
	jmp	.L715
.L756:
	movl	$0, %eax
	jmp	.L714
.L757:
	movl	$1, %eax
	jmp	.L714
.L719:
	sarl	%edx
	movslq	%edx, %rdx
	leaq	2040(%rdx,%r8), %rdx
	movsd	(%r9,%rdx,8), %xmm1
.L720:
	mulsd	%xmm1, %xmm0
	movl	68(%rsi), %ecx
	addl	$15, %ecx
	movq	%r10, %rdx
	salq	%cl, %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rdx, %xmm1
	divsd	%xmm1, %xmm0
	movsd	15552(%rbx,%rax,8), %xmm1
	subsd	%xmm0, %xmm1
	movsd	%xmm1, 15552(%rbx,%rax,8)
.L718:
	addq	$1, %rax
	cmpq	$32, %rax
	je	.L717
.L721:
	movl	%eax, %edx
	cmpl	%eax, %edi
	je	.L718
	movsd	17112(%rsi), %xmm0
	testb	$1, %al
	je	.L719
	sarl	%edx
	movslq	%edx, %rdx
	leaq	2056(%rdx,%r8), %rdx
	movsd	(%r9,%rdx,8), %xmm1
	jmp	.L720
.L717:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	cmpl	$0, 17124(%rdx,%rax)
	je	.L722
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	addq	%rdx, %rax
	movsd	.LC121(%rip), %xmm1
	mulsd	17112(%rax), %xmm1
	movl	72(%rax), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	divsd	%xmm0, %xmm1
	leaq	15808(%rdx,%r12), %rax
	leaq	16320(%rdx), %rcx
	addq	%r12, %rcx
	movsd	.LC114(%rip), %xmm2
	movsd	.LC112(%rip), %xmm5
	movapd	%xmm2, %xmm4
	movsd	.LC111(%rip), %xmm3
	jmp	.L725
.L760:
	movapd	%xmm5, %xmm0
.L723:
	mulsd	%xmm1, %xmm0
	addsd	(%rdx), %xmm0
	movsd	%xmm0, (%rdx)
	addq	$8, %rax
	cmpq	%rcx, %rax
	je	.L722
.L725:
	movq	%rax, %rdx
	ucomisd	776(%rax), %xmm2
	jp	.L760
	ucomisd	776(%rax), %xmm4
	movapd	%xmm3, %xmm0
	je	.L723
	jmp	.L760
.L722:
	leaq	floats(%rip), %r14
	leaq	16320(%r14,%r12), %rsi
	leaq	16328(%r14,%r12), %rdi
	movl	$120, %edx
	call	memmove@PLT
	leaq	16448(%r14,%r12), %rsi
	leaq	16456(%r14,%r12), %rdi
	movl	$120, %edx
	call	memmove@PLT
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rax
	addq	%r14, %rax
	movsd	(%rsp), %xmm7
	movsd	%xmm7, 16320(%rax)
	movsd	8(%rsp), %xmm7
	movsd	%xmm7, 16448(%rax)
	movslq	60(%rax), %rcx
	imulq	$2145, %rdx, %rdx
	leaq	1944(%rcx,%rdx), %rdx
	pxor	%xmm0, %xmm0
	cvtsi2sdl	64(%rax), %xmm0
	movsd	%xmm0, (%r14,%rdx,8)
	movl	$0, %eax
	pxor	%xmm1, %xmm1
	movq	%r14, %rsi
	movslq	%ebp, %rcx
	imulq	$2145, %rcx, %rcx
	jmp	.L728
.L726:
	movl	%eax, %edx
	sarl	%edx
	movslq	%edx, %rdx
	leaq	2040(%rdx,%rcx), %rdx
	movsd	(%rsi,%rdx,8), %xmm2
.L727:
	mulsd	%xmm2, %xmm0
	addsd	%xmm0, %xmm1
	addq	$1, %rax
	cmpq	$32, %rax
	je	.L787
.L728:
	movsd	15552(%rbx,%rax,8), %xmm0
	testb	$1, %al
	je	.L726
	movl	%eax, %edx
	sarl	%edx
	movslq	%edx, %rdx
	leaq	2056(%rdx,%rcx), %rdx
	movsd	(%rsi,%rdx,8), %xmm2
	jmp	.L727
.L787:
	mulsd	.LC122(%rip), %xmm1
	cmpl	$0, 160(%rsp)
	je	.L729
	movl	$15, %ecx
	subl	152(%rsp), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	movapd	%xmm1, %xmm3
	divsd	%xmm0, %xmm3
	cvttsd2siq	%xmm3, %rax
	pxor	%xmm2, %xmm2
	cvtsi2sdq	%rax, %xmm2
	comisd	%xmm3, %xmm2
	jbe	.L730
	subsd	.LC111(%rip), %xmm2
.L730:
	mulsd	%xmm0, %xmm2
	mulsd	.LC123(%rip), %xmm0
	addsd	%xmm0, %xmm2
	movq	%xmm2, %r14
.L732:
	movq	168(%rsp), %rax
	movsd	%xmm1, (%rax)
	movq	%r14, %xmm7
	subsd	%xmm7, %xmm1
	movsd	%xmm1, (%r15)
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movsd	17104(%rax), %xmm0
	movq	168(%rsp), %rdi
	movsd	(%rdi), %xmm2
	movsd	17096(%rax), %xmm1
	cmpl	$1, %r13d
	jbe	.L771
	cmpl	$8, %r13d
	je	.L771
	cmpl	$2, %r13d
	je	.L739
	cmpl	$0, 136(%rsp)
	jne	.L739
	mulsd	%xmm2, %xmm0
	mulsd	%xmm7, %xmm1
	subsd	%xmm1, %xmm0
	mulsd	.LC125(%rip), %xmm0
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	pxor	%xmm2, %xmm2
	leaq	floats(%rip), %rdx
	cmpl	$0, 84(%rdx,%rax)
	je	.L740
	movq	%rax, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movl	80(%rax), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	pxor	%xmm2, %xmm2
	cvtsi2sdq	%rdx, %xmm2
	mulsd	%xmm0, %xmm2
	addsd	17136(%rax), %xmm2
.L740:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movsd	%xmm2, 17136(%rax)
	movl	76(%rax), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rdx, %xmm1
	mulsd	%xmm1, %xmm0
	addsd	%xmm2, %xmm0
	addsd	17128(%rax), %xmm0
	movapd	%xmm0, %xmm2
	mulsd	.LC126(%rip), %xmm2
	cvttsd2siq	%xmm2, %rax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	comisd	%xmm2, %xmm1
	jbe	.L741
	subsd	.LC111(%rip), %xmm1
.L741:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	mulsd	.LC127(%rip), %xmm1
	subsd	%xmm1, %xmm0
	leaq	floats(%rip), %rdx
	movsd	%xmm0, 17128(%rdx,%rax)
	jmp	.L743
.L729:
	leaq	floats(%rip), %rax
	leaq	15808(%rax,%r12), %rax
	leaq	16320+floats(%rip), %rcx
	addq	%r12, %rcx
	pxor	%xmm2, %xmm2
	movsd	.LC114(%rip), %xmm3
	movsd	.LC112(%rip), %xmm6
	movapd	%xmm3, %xmm5
	movsd	.LC111(%rip), %xmm4
	jmp	.L735
.L761:
	movapd	%xmm6, %xmm0
.L733:
	mulsd	(%rdx), %xmm0
	addsd	%xmm0, %xmm2
	addq	$8, %rax
	cmpq	%rcx, %rax
	je	.L788
.L735:
	movq	%rax, %rdx
	ucomisd	768(%rax), %xmm3
	jp	.L761
	ucomisd	768(%rax), %xmm5
	movapd	%xmm4, %xmm0
	je	.L733
	jmp	.L761
.L788:
	mulsd	.LC124(%rip), %xmm2
	subsd	%xmm2, %xmm1
	movq	.LC114(%rip), %r14
	pxor	%xmm0, %xmm0
	comisd	%xmm0, %xmm1
	jnb	.L732
	movq	.LC113(%rip), %r14
	jmp	.L732
.L771:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movq	$0x000000000, 17128(%rax)
	movq	$0x000000000, 17136(%rax)
.L739:
	cmpl	$2, %r13d
	je	.L749
.L743:
	leal	-4(%r13), %eax
	cmpl	$3, %eax
	ja	.L750
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movq	$0x000000000, 15512(%rax)
	movq	$0x000000000, 15520(%rax)
	movsd	15504(%rax), %xmm0
	mulsd	(%r15), %xmm0
	mulsd	.LC129(%rip), %xmm0
	mulsd	.LC117(%rip), %xmm0
	movsd	%xmm0, 15512(%rax)
	movsd	%xmm0, 15520(%rax)
	movl	$2, (%rsp)
.L748:
	leaq	floats(%rip), %rsi
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	addq	%rsi, %rax
	movsd	15472(%rax), %xmm0
	movsd	%xmm0, 15480(%rax)
	movq	$0x000000000, 15464(%rax)
	movq	$0x000000000, 15472(%rax)
	movq	32(%rsp), %rax
	leaq	6368(%rsi), %rcx
	addq	%r12, %rcx
	imulq	$-17160, 40(%rsp), %rdx
	subq	%rsi, %rdx
	pxor	%xmm1, %xmm1
	movapd	%xmm1, %xmm2
.L744:
	movsd	(%rax), %xmm0
	movapd	%xmm0, %xmm3
	mulsd	3072(%rdx,%rax,2), %xmm3
	addsd	%xmm3, %xmm2
	mulsd	3080(%rdx,%rax,2), %xmm0
	addsd	%xmm0, %xmm1
	addq	$8, %rax
	cmpq	%rcx, %rax
	jne	.L744
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movsd	.LC4(%rip), %xmm0
	mulsd	%xmm0, %xmm2
	movsd	%xmm2, 15464(%rax)
	mulsd	%xmm0, %xmm1
	movsd	%xmm1, 15472(%rax)
	leal	-3(%r13), %ecx
	movl	$0, %edx
	cmpl	$4, %ecx
	ja	.L745
	cmpl	$0, 144(%rsp)
	setne	%al
	cmpl	$0, 136(%rsp)
	sete	%dl
	movzbl	%dl, %edx
	andl	%eax, %edx
.L745:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rsi
	movl	%edx, 17120(%rsi,%rax)
	movl	$0, %edx
	cmpl	$1, %ecx
	ja	.L746
	movl	160(%rsp), %eax
	orl	136(%rsp), %eax
	sete	%dl
	movzbl	%dl, %edx
.L746:
	leaq	floats(%rip), %rax
	movslq	%ebp, %rbx
	imulq	$17160, %rbx, %rbx
	addq	%rax, %rbx
	movl	%edx, 17124(%rbx)
	movsd	(%r15), %xmm0
	movsd	%xmm0, 17112(%rbx)
	movq	168(%rsp), %rdi
	movsd	(%rdi), %xmm0
	movsd	%xmm0, 17096(%rbx)
	movq	%r14, 17104(%rbx)
	leaq	16576(%rax,%r12), %rsi
	leaq	16584(%rax,%r12), %rdi
	movl	$512, %edx
	call	memmove@PLT
	movq	%r14, 16576(%rbx)
	movl	(%rsp), %eax
	movl	%eax, 15528(%rbx)
	cmpl	$0, 136(%rsp)
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 15536(%rbx)
	movl	%r13d, 15540(%rbx)
	cmpl	$0, 160(%rsp)
	je	.L747
	movsd	.LC128(%rip), %xmm0
	mulsd	(%r15), %xmm0
	mulsd	%xmm0, %xmm0
	addsd	17144(%rbx), %xmm0
	movsd	%xmm0, 17144(%rbx)
	addl	$1, 17152(%rbx)
.L747:
	movsd	.LC128(%rip), %xmm0
	movq	168(%rsp), %rax
	movapd	%xmm0, %xmm1
	mulsd	(%rax), %xmm1
	movsd	%xmm1, (%rax)
	mulsd	(%r15), %xmm0
	movsd	%xmm0, (%r15)
.L704:
	addq	$72, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L750:
	.cfi_restore_state
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movq	$0x000000000, 15512(%rax)
	movq	$0x000000000, 15520(%rax)
	movl	$0, (%rsp)
	jmp	.L748
.L749:
	movslq	%ebp, %rdx
	imulq	$17160, %rdx, %rdx
	leaq	floats(%rip), %rax
	addq	%rdx, %rax
	movq	$0x000000000, 15520(%rax)
	movsd	(%rsp), %xmm0
	mulsd	15504(%rax), %xmm0
	mulsd	.LC117(%rip), %xmm0
	movsd	%xmm0, 15512(%rax)
	movl	$1, (%rsp)
	jmp	.L748
.L783:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %r14
	addq	%rax, %r14
	movsd	15464(%r14), %xmm0
	movl	$0, %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 48(%rsp)
	movsd	15480(%r14), %xmm0
	movl	$0, %edx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 15488(%r14)
	jmp	.L711
.L784:
	movslq	%ebp, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %r14
	addq	%rax, %r14
	movl	$0, %edx
	movsd	15464(%r14), %xmm0
	movl	$0, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 48(%rsp)
	movl	$0, %edx
	movsd	15480(%r14), %xmm0
	movl	$1, %esi
	movq	%rbx, %rdi
	call	float_echo_half
	movsd	%xmm0, 15488(%r14)
	jmp	.L711
	.cfi_endproc
.LFE148:
	.size	mz_model_float_symbol, .-mz_model_float_symbol
	.section	.rodata.str1.8
	.align 8
.LC130:
	.string	"mz_model_float_theta: bad pair"
	.text
	.globl	mz_model_float_theta
	.type	mz_model_float_theta, @function
mz_model_float_theta:
.LFB149:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC130(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L791
	movslq	%ebx, %rbx
	imulq	$17160, %rbx, %rbx
	leaq	floats(%rip), %rax
	movsd	17128(%rax,%rbx), %xmm0
.L789:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L791:
	.cfi_restore_state
	pxor	%xmm0, %xmm0
	jmp	.L789
	.cfi_endproc
.LFE149:
	.size	mz_model_float_theta, .-mz_model_float_theta
	.section	.rodata.str1.8
	.align 8
.LC131:
	.string	"mz_model_float_mse_clear: bad pair"
	.text
	.globl	mz_model_float_mse_clear
	.type	mz_model_float_mse_clear, @function
mz_model_float_mse_clear:
.LFB150:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC131(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L793
	movslq	%ebx, %rbx
	imulq	$17160, %rbx, %rbx
	leaq	floats(%rip), %rax
	addq	%rbx, %rax
	movq	$0x000000000, 17144(%rax)
	movl	$0, 17152(%rax)
.L793:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE150:
	.size	mz_model_float_mse_clear, .-mz_model_float_mse_clear
	.section	.rodata.str1.1
.LC132:
	.string	"mz_model_float_mse: bad pair"
	.text
	.globl	mz_model_float_mse
	.type	mz_model_float_mse, @function
mz_model_float_mse:
.LFB151:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movq	%rsi, %rbp
	movl	$0, (%rsi)
	leaq	.LC132(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L798
	movslq	%ebx, %rax
	imulq	$17160, %rax, %rax
	leaq	floats(%rip), %rdx
	movl	17152(%rdx,%rax), %eax
	movl	%eax, 0(%rbp)
	pxor	%xmm0, %xmm0
	testl	%eax, %eax
	je	.L796
	movslq	%ebx, %rbx
	imulq	$17160, %rbx, %rbx
	pxor	%xmm1, %xmm1
	cvtsi2sdl	%eax, %xmm1
	movsd	17144(%rdx,%rbx), %xmm0
	divsd	%xmm1, %xmm0
.L796:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L798:
	.cfi_restore_state
	pxor	%xmm0, %xmm0
	jmp	.L796
	.cfi_endproc
.LFE151:
	.size	mz_model_float_mse, .-mz_model_float_mse
	.section	.rodata.str1.1
.LC133:
	.string	"mz_model_pair_reset: bad pair"
	.text
	.globl	mz_model_pair_reset
	.type	mz_model_pair_reset, @function
mz_model_pair_reset:
.LFB154:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	.LC133(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L801
	movq	%rax, %rdx
	movl	(%rax), %esi
	movq	$0, (%rax)
	movq	$0, 1864(%rax)
	leaq	8(%rax), %rdi
	andq	$-8, %rdi
	movq	%rax, %rcx
	subq	%rdi, %rcx
	addl	$1872, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movl	%esi, (%rdx)
	movl	$32767, 1796(%rdx)
	movl	$8388607, 1800(%rdx)
	movl	$1, 1816(%rdx)
	movl	$65535, 1832(%rdx)
	movl	$-1, 1844(%rdx)
	movl	$-1, 1848(%rdx)
	movq	$-1, 1856(%rdx)
	movl	%ebx, %edi
	call	echo_pair_clear
	movl	%ebx, %edi
	call	vit_clear
	movslq	%ebx, %rcx
	movq	%rcx, %rdx
	salq	$4, %rdx
	leaq	(%rdx,%rcx), %rax
	leaq	seqs(%rip), %rsi
	leaq	(%rsi,%rax,4), %rax
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%rax)
	movups	%xmm0, 16(%rax)
	movups	%xmm0, 32(%rax)
	movups	%xmm0, 48(%rax)
	movl	$0, 64(%rax)
	addq	%rcx, %rdx
	movl	$0, (%rsi,%rdx,4)
	movl	%ebx, %edi
	call	rxd_clear
.L801:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE154:
	.size	mz_model_pair_reset, .-mz_model_pair_reset
	.section	.rodata.str1.1
.LC134:
	.string	"mz_model_set_role: bad pair"
	.section	.rodata.str1.8
	.align 8
.LC135:
	.string	"mz_model_set_role: role not 0 or 1"
	.text
	.globl	mz_model_set_role
	.type	mz_model_set_role, @function
mz_model_set_role:
.LFB155:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebp
	movl	%esi, %ebx
	leaq	.LC134(%rip), %rsi
	call	pair_get
	testq	%rax, %rax
	je	.L804
	cmpl	$1, %ebx
	ja	.L808
	movl	%ebx, (%rax)
.L804:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L808:
	.cfi_restore_state
	movl	%ebx, %edx
	movl	%ebp, %es