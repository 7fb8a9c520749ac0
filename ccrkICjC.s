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
	movl	%edx, 15552(%r