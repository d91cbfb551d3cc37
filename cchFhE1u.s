	.file	"frb_model.c"
	.text
	.type	record_find, @function
record_find:
.LFB31:
	.cfi_startproc
	movl	8(%rdi), %r8d
	testl	%r8d, %r8d
	jle	.L5
	movq	(%rdi), %rax
	addq	$600, %rax
	movl	$0, %ecx
	jmp	.L4
.L3:
	addl	$1, %ecx
	addq	$624, %rax
	cmpl	%r8d, %ecx
	je	.L7
.L4:
	cmpq	%rsi, 8(%rax)
	jne	.L3
	cmpl	%edx, (%rax)
	jne	.L3
	jmp	.L1
.L7:
	movl	$-1, %ecx
.L1:
	movl	%ecx, %eax
	ret
.L5:
	movl	$-1, %ecx
	jmp	.L1
	.cfi_endproc
.LFE31:
	.size	record_find, .-record_find
	.type	record_remove, @function
record_remove:
.LFB32:
	.cfi_startproc
	movq	%rdi, %rdx
	movq	(%rdi), %rdi
	movslq	%esi, %rax
	imulq	$624, %rax, %rax
	addq	%rdi, %rax
	movslq	8(%rdx), %rcx
	imulq	$624, %rcx, %rcx
	leaq	-624(%rdi,%rcx), %rsi
	movl	$78, %ecx
	movq	%rax, %rdi
	rep movsq
	subl	$1, 8(%rdx)
	ret
	.cfi_endproc
.LFE32:
	.size	record_remove, .-record_remove
	.type	line_prune, @function
line_prune:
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
	movq	%rdi, %r12
	movq	208+model(%rip), %rbx
	movl	192+model(%rip), %edx
	testl	%edx, %edx
	jle	.L10
	movq	184+model(%rip), %rax
	movslq	%edx, %rdx
	imulq	$7336, %rdx, %rdx
	addq	%rax, %rdx
	jmp	.L12
.L11:
	addq	$7336, %rax
	cmpq	%rdx, %rax
	je	.L10
.L12:
	cmpl	$0, (%rax)
	je	.L11
	movq	48(%rax), %rcx
	cmpq	%rcx, %rbx
	cmovg	%rcx, %rbx
	jmp	.L11
.L10:
	cmpl	$0, 8(%r12)
	jle	.L9
	movl	$0, %ebp
	jmp	.L18
.L14:
	addq	$1, %rax
	cmpq	$64, %rax
	je	.L25
.L16:
	btq	%rax, %rcx
	jnc	.L14
	cmpq	%rbx, 88(%rdx,%rax,8)
	jl	.L14
	addl	$1, %ebp
.L19:
	cmpl	%ebp, 8(%r12)
	jle	.L9
.L18:
	movslq	%ebp, %rdx
	imulq	$624, %rdx, %rdx
	addq	(%r12), %rdx
	movq	64(%rdx), %rcx
	movl	$0, %eax
	jmp	.L16
.L25:
	movl	%ebp, %esi
	movq	%r12, %rdi
	call	record_remove
	jmp	.L19
.L9:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE37:
	.size	line_prune, .-line_prune
	.type	beat_lanes, @function
beat_lanes:
.LFB38:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdx, %r10
	movq	%rcx, %r11
	movl	28(%rdi), %ecx
	movl	$1, %r9d
	salq	%cl, %r9
	movq	16(%rdi), %rax
	movq	%r9, %rdx
	negq	%rdx
	andq	%rax, %rdx
	movl	32(%rdi), %ebx
	testl	%esi, %esi
	je	.L31
	testl	%ebx, %ebx
	jne	.L27
.L31:
	movl	%eax, %ecx
	andl	$31, %ecx
	andl	$31, %edx
	leal	-1(%rdx,%r9), %edx
.L29:
	movl	%ecx, (%r11)
	movl	%edx, (%r8)
	movabsq	$1099511627744, %rdx
	andq	%rdx, %rax
	movq	%rax, (%r10)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L27:
	.cfi_restore_state
	movslq	%esi, %rsi
	salq	%cl, %rsi
	addq	%rdx, %rsi
	cmpl	$2, %ebx
	je	.L33
.L30:
	movl	%esi, %ecx
	andl	$31, %ecx
	leal	-1(%rcx,%r9), %edx
	movq	%rsi, %rax
	jmp	.L29
.L33:
	movl	24(%rdi), %edx
	addl	$1, %edx
	movslq	%edx, %rdx
	salq	%cl, %rdx
	movq	%rdx, %rcx
	movl	$0, %edx
	divq	%rcx
	addq	$1, %rax
	imulq	%rcx, %rax
	movq	%rsi, %rdx
	subq	%rcx, %rdx
	cmpq	%rax, %rsi
	cmovnb	%rdx, %rsi
	jmp	.L30
	.cfi_endproc
.LFE38:
	.size	beat_lanes, .-beat_lanes
	.type	byte_candidates, @function
byte_candidates:
.LFB48:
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
	movl	%r9d, -4(%rsp)
	cmpl	$0, 8(%rdi)
	jle	.L41
	movq	%rdi, %r10
	movl	%esi, %eax
	movq	%rdx, %r13
	movq	%rcx, %r12
	movl	$1, %ebp
	movl	%esi, %ecx
	salq	%cl, %rbp
	movl	$0, %esi
	movl	$0, %edi
	movl	$0, %r14d
	cltq
	movq	%rax, -16(%rsp)
	leaq	10(%rax), %r15
	movl	$1, %ebx
	jmp	.L40
.L36:
	addl	$1, %edi
	addq	$624, %rsi
	cmpl	%edi, 8(%r10)
	jle	.L34
.L40:
	movq	%rsi, %rdx
	addq	(%r10), %rdx
	movq	%rbp, %rax
	andq	64(%rdx), %rax
	je	.L36
	cmpq	%r12, 72(%rdx)
	jg	.L36
	cmpq	%r13, 8(%rdx,%r15,8)
	jl	.L36
	movl	620(%rdx), %ecx
	testl	%ecx, %ecx
	jne	.L42
	testl	%r14d, %r14d
	jle	.L37
	movq	-16(%rsp), %rax
	movzbl	(%rdx,%rax), %r11d
	movq	%r8, %rax
	movslq	%r14d, %r9
	addq	%r8, %r9
.L39:
	cmpb	%r11b, (%rax)
	cmove	%ebx, %ecx
	addq	$1, %rax
	cmpq	%r9, %rax
	jne	.L39
.L37:
	testl	%ecx, %ecx
	jne	.L36
	cmpl	%r14d, -4(%rsp)
	jle	.L36
	movq	-16(%rsp), %rax
	movzbl	(%rdx,%rax), %edx
	movslq	%r14d, %rax
	movb	%dl, (%r8,%rax)
	leal	1(%r14), %r14d
	jmp	.L36
.L41:
	movl	$0, %r14d
	jmp	.L34
.L42:
	movl	$-1, %r14d
.L34:
	movl	%r14d, %eax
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
.LFE48:
	.size	byte_candidates, .-byte_candidates
	.type	op_must_precede, @function
op_must_precede:
.LFB58:
	.cfi_startproc
	movq	24(%rdi), %rax
	movq	16(%rdi), %rdx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movl	(%rsi), %ecx
	cmpl	%ecx, (%rdi)
	je	.L51
.L48:
	cmpq	%rax, 8(%rsi)
	setg	%dl
	movzbl	%dl, %edx
.L47:
	movl	%edx, %eax
	ret
.L51:
	movl	$1, %edx
	movq	8(%rsi), %rcx
	cmpq	%rcx, 8(%rdi)
	jge	.L48
	jmp	.L47
	.cfi_endproc
.LFE58:
	.size	op_must_precede, .-op_must_precede
	.type	op_may_precede, @function
op_may_precede:
.LFB59:
	.cfi_startproc
	movq	24(%rsi), %rax
	movq	16(%rsi), %rdx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movl	(%rsi), %ecx
	cmpl	%ecx, (%rdi)
	je	.L56
.L53:
	cmpq	%rax, 8(%rdi)
	setle	%dl
	movzbl	%dl, %edx
.L52:
	movl	%edx, %eax
	ret
.L56:
	movl	$0, %edx
	movq	8(%rsi), %rcx
	cmpq	%rcx, 8(%rdi)
	jle	.L53
	jmp	.L52
	.cfi_endproc
.LFE59:
	.size	op_may_precede, .-op_may_precede
	.type	amo_mask, @function
amo_mask:
.LFB81:
	.cfi_startproc
	movl	28(%rdi), %ecx
	movl	$3, %eax
	cmpl	%eax, %ecx
	cmovg	%eax, %ecx
	movl	$1, %eax
	sall	%cl, %eax
	movl	%eax, %ecx
	movl	$1, %eax
	salq	%cl, %rax
	subq	$1, %rax
	movq	16(%rdi), %rcx
	salq	%cl, %rax
	ret
	.cfi_endproc
.LFE81:
	.size	amo_mask, .-amo_mask
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC0:
	.string	"ERROR: frb_model: burst at %010lx has too many visits\n"
	.text
	.type	build_visits, @function
build_visits:
.LFB39:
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
	movq	%rdi, %rbx
	movl	24(%rdi), %r13d
	movl	$0, 84(%rdi)
	movl	32(%rdi), %eax
	cmpl	$3, %eax
	je	.L59
	movl	28(%rdi), %ecx
	cmpl	$5, %ecx
	jg	.L59
	cmpl	$2, %eax
	je	.L77
	movl	$0, 7288(%rdi)
	jmp	.L71
.L77:
	movl	%r13d, %eax
	andl	$-3, %eax
	cmpl	$1, %eax
	je	.L72
	movl	%r13d, %eax
	andl	$-9, %eax
	cmpl	$7, %eax
	je	.L72
.L59:
	movl	$1, 7288(%rbx)
.L58:
	addq	$24, %rsp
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
.L72:
	.cfi_restore_state
	movq	$-1, %rax
	salq	%cl, %rax
	notq	%rax
	andq	16(%rbx), %rax
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 7288(%rbx)
	jne	.L58
.L71:
	testl	%r13d, %r13d
	js	.L58
	movl	$0, %r12d
	leaq	4(%rsp), %r15
	movq	%rsp, %r14
	movl	$1, %ebp
	jmp	.L69
.L79:
	movq	16(%rbx), %rsi
	leaq	.LC0(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	movq	stdout@GOTPCREL(%rip), %rax
	movq	(%rax), %rdi
	call	fflush@PLT
	jmp	.L58
.L66:
	movq	%rbp, %rsi
	salq	%cl, %rsi
	orq	%rsi, 96(%rdx)
.L67:
	addl	$1, %eax
	addl	$1, %ecx
	cmpl	%edi, %eax
	je	.L65
.L68:
	testl	%r8d, %r8d
	je	.L66
	movq	72(%rbx), %rsi
	movl	(%rsi,%r9), %esi
	btl	%eax, %esi
	jnc	.L67
	jmp	.L66
.L65:
	addq	$1, %r12
	cmpl	%r12d, %r13d
	jl	.L78
.L69:
	leaq	8(%rsp), %rdx
	movq	%r15, %r8
	movq	%r14, %rcx
	movl	%r12d, %esi
	movq	%rbx, %rdi
	call	beat_lanes
	movq	8(%rsp), %rcx
	movq	%rcx, %rsi
	shrq	$6, %rsi
	movl	84(%rbx), %eax
	testl	%eax, %eax
	je	.L63
	leal	-1(%rax), %edx
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	cmpq	%rsi, 88(%rbx,%r