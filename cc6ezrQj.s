	.file	"cps_error.c"
	.text
	.type	same_header, @function
same_header:
.LFB24:
	.cfi_startproc
	movl	%edx, %ecx
	movl	20(%rdi), %edx
	movl	$0, %eax
	cmpl	%ecx, %edx
	jg	.L1
	movl	(%rsi), %ecx
	xorl	4(%rdi), %ecx
	testl	$-16385, %ecx
	jne	.L1
	cmpl	$1, %edx
	jle	.L6
	movl	$1, %eax
.L3:
	movl	4(%rdi,%rax,4), %ecx
	cmpl	%ecx, (%rsi,%rax,4)
	jne	.L7
	addq	$1, %rax
	cmpl	%eax, %edx
	jg	.L3
	movl	$1, %eax
	ret
.L6:
	movl	$1, %eax
	ret
.L7:
	movl	$0, %eax
.L1:
	ret
	.cfi_endproc
.LFE24:
	.size	same_header, .-same_header
	.type	contain_credits, @function
contain_credits:
.LFB28:
	.cfi_startproc
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	$0, 33552(%rax)
	jle	.L15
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
	movl	$0, %ebp
	leaq	256(%rsi), %r13
	jmp	.L12
.L11:
	addl	$1, %ebp
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	%ebp, 33552(%rax)
	jle	.L18
.L12:
	movl	%ebp, %edi
	call	cm_exp_at@PLT
	movq	%rax, %rbx
	cmpl	%r12d, 316(%rax)
	jne	.L11
	cmpl	$0, 264(%rax)
	je	.L11
	movq	56(%rax), %rdx
	movq	320(%rax), %rsi
	movq	%r13, %rcx
	movl	%r12d, %edi
	call	cm_credit_returned@PLT
	movq	320(%rbx), %rsi
	movl	$0, %ecx
	movl	$-1, %edx
	movl	%r12d, %edi
	call	cm_credit_settle@PLT
	jmp	.L11
.L18:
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
.L15:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	ret
	.cfi_endproc
.LFE28:
	.size	contain_credits, .-contain_credits
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC0:
	.string	"parity mark: no TLP from port %d is expected with header [%s]"
	.text
	.type	apply, @function
apply:
.LFB31:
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
	movq	%rsi, 16(%rsp)
	movl	40(%rdi), %ecx
	movl	%ecx, 24(%rsp)
	testl	%ecx, %ecx
	jne	.L19
	movq	%rdi, %r12
	movl	$1, 40(%rdi)
	movq	%rsi, 56(%rdi)
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	$0, 33552(%rax)
	jle	.L21
	movl	%ecx, %r13d
	movl	%ecx, 28(%rsp)
	jmp	.L31
.L25:
	movq	8(%rsp), %rax
	movl	$1, 264(%rax)
	movl	$0, 268(%rax)
	movl	$1, 272(%rax)
	movl	$1, 28(%rsp)
.L22:
	addl	$1, %r13d
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	%r13d, 33552(%rax)
	jle	.L54
.L31:
	movl	%r13d, %edi
	call	cm_exp_at@PLT
	movq	%rax, 8(%rsp)
	movl	(%r12), %ecx
	cmpl	%ecx, 8(%rax)
	jne	.L22
	movl	64(%rax), %r15d
	testl	%r15d, %r15d
	jle	.L22
	leaq	76(%rax), %r14
	movq	%r14, %rbx
	movl	24(%rsp), %ebp
.L23:
	movl	(%rbx), %edx
	movq	4(%rbx), %rsi
	movq	%r12, %rdi
	call	same_header
	addl	$1, %ebp
	addq	$24, %rbx
	cmpl	%r15d, %ebp
	jge	.L44
	testl	%eax, %eax
	je	.L23
.L44:
	testl	%eax, %eax
	je	.L22
	movl	28(%r12), %eax
	movl	%eax, 28(%rsp)
	testl	%eax, %eax
	je	.L25
	cmpl	$1, %eax
	je	.L43
	movq	8(%rsp), %rax
	movl	$0, 268(%rax)
	movl	$1, 272(%rax)
	movl	$1, 28(%rsp)
	jmp	.L22
.L43:
	movl	24(%rsp), %ebx
	jmp	.L26
.L55:
	movl	(%r14), %r15d
	movslq	%r15d, %rdi
	salq	$2, %rdi
	call	malloc@PLT
	movq	%rax, 12(%r14)
	testl	%r15d, %r15d
	jle	.L28
	movl	$0, %eax
.L29:
	movq	12(%rbp), %rdx
	movl	$-1, (%rdx,%rax,4)
	addq	$1, %rax
	cmpl	%eax, 0(%rbp)
	jg	.L29
	jmp	.L28
.L30:
	addl	$1, %ebx
	addq	$24, %r14
	movq	8(%rsp), %rax
	cmpl	%ebx, 64(%rax)
	jle	.L22
.L26:
	movq	%r14, %rbp
	movq	4(%r14), %rax
	orl	$16384, (%rax)
	cmpq	$0, 12(%r14)
	je	.L55
.L28:
	movl	32(%r12), %eax
	testl	%eax, %eax
	js	.L30
	cmpl	0(%rbp), %eax
	jge	.L30
	cltq
	movq	12(%rbp), %rdx
	movl	$0, (%rdx,%rax,4)
	jmp	.L30
.L54:
	cmpl	$0, 28(%rsp)
	je	.L21
.L32:
	leaq	4(%r12), %rdx
	movl	48(%r12), %r9d
	movabsq	$2305843009213693951, %r8
	movq	16(%rsp), %rcx
	movl	$22, %esi
	movl	$0, %edi
	call	cm_cfg_record_error@PLT
	cmpl	$0, 36(%r12)
	jne	.L33
	movl	$284, %ebx
	movabsq	$2305843009213693951, %rbp
.L34:
	movl	48(%r12), %r9d
	movq	%rbp, %r8
	movq	16(%rsp), %rcx
	movl	$-1, %edx
	movl	%ebx, %esi
	movl	$0, %edi
	call	cm_cfg_event_open@PLT
	addl	$4, %ebx
	cmpl	$300, %ebx
	jne	.L34
.L35:
	movl	24(%r12), %eax
	leal	424(,%rax,4), %esi
	movl	%esi, %eax
	sarl	$2, %eax
	cltq
	movq	cm@GOTPCREL(%rip), %rdx
	movl	20(%rdx,%rax,4), %edi
	cmpl	$0, 28(%r12)
	setne	%cl
	movzbl	%cl, %ecx
	sall	$4, %ecx
	movl	%edi, %edx
	shrl	%cl, %edx
	movzwl	%dx, %edx
	cmpl	$65535, %edx
	adcl	$0, %edx
	movl	$65535, %eax
	sall	%cl, %eax
	notl	%eax
	andl	%edi, %eax
	sall	%cl, %edx
	orl	%eax, %edx
	movl	48(%r12), %r9d
	movabsq	$2305843009213693951, %r8
	movq	16(%rsp), %rcx
	movl	$0, %edi
	call	cm_cfg_event_value@PLT
	cmpl	$0, 36(%r12)
	jne	.L56
.L37:
	movl	28(%r12), %ebx
	testl	%ebx, %ebx
	je	.L57
.L19:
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
.L21:
	.cfi_restore_state
	leaq	76(%r12), %rdx
	movl	(%r12), %esi
	leaq	.LC0(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
	jmp	.L32
.L33:
	cmpl	$1, 28(%r12)
	jne	.L35
	movl	48(%r12), %r9d
	movabsq	$2305843009213693951, %r8
	movq	16(%rsp), %rcx
	movl	$16384, %edx
	movl	$284, %esi
	movl	$0, %edi
	call	cm_cfg_event_open@PLT
	jmp	.L35
.L56:
	movq	cm@GOTPCREL(%rip), %rax
	movl	440(%rax), %edx
	andb	$-2, %dh
	movl	48(%r12), %r9d
	movabsq	$2305843009213693951, %r8
	movq	16(%rsp), %rcx
	movl	$420, %esi
	movl	$0, %edi
	call	cm_cfg_event_value@PLT
	jmp	.L37
.L57:
	movl	(%r12), %ebp
	testl	%ebp, %ebp
	js	.L19
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	4(%rax), %ebp
	jge	.L19
	movl	$1, %edx
	movl	%ebp, %ecx
	sall	%cl, %edx
	movl	48(%r12), %r9d
	movabsq	$2305843009213693951, %r8
	movq	16(%rsp), %rcx
	movl	$416, %esi
	movl	$0, %edi
	call	cm_cfg_event_bits@PLT
	movslq	%ebp, %rax
	leaq	(%rax,%rax,2), %rcx
	leaq	contain(%rip), %rdx
	movabsq	$2305843009213693951, %rax
	cmpq	%rax, (%rdx,%rcx,8)
	je	.L38
	movabsq	$2305843009213693951, %rax
	cmpq	%rax, 16(%rdx,%rcx,8)
	je	.L39
.L38:
	leaq	contain(%rip), %rcx
	movslq	%ebp, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rsi
	movq	16(%rsp), %rdi
	movq	%rdi, (%rcx,%rsi,8)
	movq	%rsi, %rdi
	movabsq	$2305843009213693951, %rsi
	movq	%rsi, 8(%rcx,%rdi,8)
	movq	%rsi, 16(%rcx,%rdi,8)
.L39:
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	$0, 33552(%rax)
	jg	.L42
	jmp	.L19
.L40:
	movl	$1, 264(%rax)
	movl	$1, 272(%rax)
.L41:
	addl	$1, %ebx
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	33552(%rax), %ebx
	jge	.L19
.L42:
	movl	%ebx, %edi
	call	cm_exp_at@PLT
	movl	8(%rax), %edx
	cmpl	%edx, %ebp
	je	.L40
	cmpl	$-1, %edx
	jne	.L41
	cmpl	316(%rax), %ebp
	jne	.L41
	jmp	.L40
	.cfi_endproc
.LFE31:
	.size	apply, .-apply
	.globl	cm_err_reset
	.type	cm_err_reset, @function
cm_err_reset:
.LFB23:
	.cfi_startproc
	movl	$0, nmarks(%rip)
	leaq	contain(%rip), %rax
	leaq	192(%rax), %rdx
	movabsq	$2305843009213693951, %rcx
	jmp	.L60
.L59:
	addq	$24, %rax
	cmpq	%rdx, %rax
	je	.L62
.L60:
	testl	%edi, %edi
	jne	.L59
	movq	%rcx, (%rax)
	movq	%rcx, 8(%rax)
	movq	%rcx, 16(%rax)
	jmp	.L59
.L62:
	ret
	.cfi_endproc
.LFE23:
	.size	cm_err_reset, .-cm_err_reset
	.globl	cm_err_contained
	.type	cm_err_contained, @function
cm_err_contained:
.LFB27:
	.cfi_startproc
	movq	%rsi, %rax
	movslq	%edi, %rdx
	leaq	(%rdx,%rdx,2), %rsi
	movl	$0, %edx
	leaq	contain(%rip), %rcx
	cmpq	%rax, (%rcx,%rsi,8)
	jg	.L63
	leaq	contain(%rip), %rdx
	movq	16(%rdx,%rsi,8), %rcx
	movabsq	$2305843009213693951, %rdx
	cmpq	%rdx, %rcx
	je	.L65
	leaq	4(%rcx), %rsi
	movl	$0, %edx
	cmpq	%rax, %rsi
	jl	.L63
	subq	$3, %rcx
	movl	$1, %edx
	cmpq	%rax, %rcx
	jle	.L63
.L65:
	movslq	%edi, %rdi
	leaq	(%rdi,%rdi,2), %rcx
	leaq	contain(%rip), %rdx
	cmpq	%rax, 8(%rdx,%rcx,8)
	setle	%dl
	movzbl	%dl, %edx
	addl	$1, %edx
.L63:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE27:
	.size	cm_err_contained, .-cm_err_contained
	.globl	cm_err_apb_write
	.type	cm_err_apb_write, @function
cm_err_apb_write:
.LFB29:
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
	movq	%rdx, %r12
	movl	%edi, %eax
	sarl	$2, %eax
	cltq
	movq	cm@GOTPCREL(%rip), %rdx
	movl	20(%rdx,%rax,4), %edx
	cmpl	$416, %edi
	je	.L71
	cmpl	$420, %edi
	je	.L72
	leaq	-3(%r12), %rcx
	movl	$0, %r9d
	movq	%r12, %r8
	movl	$0, %edx
	movl	%edi, %esi
	movl	$0, %edi
	call	cm_cfg_event_value@PLT
.L70:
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
.L71:
	.cfi_restore_state
	movl	%esi, %r13d
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	$0, 4(%rax)
	jle	.L70
	leaq	contain(%rip), %rbp
	movl	$0, %ebx
	movabsq	$2305843009213693951, %r14
	jmp	.L77
.L76:
	movq	%r12, %rsi
	movl	%ebx, %edi
	call	contain_credits
.L75:
	addl	$1, %ebx
	addq	$24, %rbp
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	%ebx, 4(%rax)
	jle	.L70
.L77:
	btl	%ebx, %r13d
	jnc	.L75
	cmpq	%r14, 0(%rbp)
	je	.L75
	cmpq	%r14, 16(%rbp)
	jne	.L75
	movq	%r12, 16(%rbp)
	cmpq	%r14, 8(%rbp)
	jne	.L76
	movq	%r12, 8(%rbp)
	jmp	.L76
.L72:
	movl	%edx, %eax
	andl	$3, %eax
	cmpl	$3, %eax
	je	.L78
	movl	%edx, %eax
	xorl	$12, %eax
	testb	$12, %al
	jne	.L70
.L78:
	leaq	-3(%r12), %rcx
	andb	$-2, %dh
	movl	$0, %r9d
	movq	%r12, %r8
	movl	$420, %esi
	movl	$0, %edi
	call	cm_cfg_event_value@PLT
	jmp	.L70
	.cfi_endproc
.LFE29:
	.size	cm_err_apb_write, .-cm_err_apb_write
	.section	.rodata.str1.8
	.align 8
.LC1:
	.string	"parity mark: port %d, hop %d, kind %d out of range"
	.align 8
.LC2:
	.string	"parity mark: more than %d corrupted TLPs in one test"
	.text
	.globl	cm_err_mark
	.type	cm_err_mark, @function
cm_err_mark:
.LFB32:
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
	movl	%edi, %ebx
	movq	%rsi, 8(%rsp)
	movl	%edx, 20(%rsp)
	movl	%ecx, %ebp
	movl	%r8d, 16(%rsp)
	movl	%r9d, 40(%rsp)
	testl	%edi, %edi
	js	.L83
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	%edi, 4(%rax)
	jle	.L83
	cmpl	$2, %ecx
	ja	.L83
	cmpl	$2, %r8d
	ja	.L83
	testl	%edx, %edx
	jle	.L83
	cmpl	$256, nmarks(%rip)
	je	.L94
	movabsq	$2305843009213693951, %rdi
	call	cm_rx_release@PLT
	movl	nmarks(%rip), %r14d
	leal	1(%r14), %eax
	movl	%eax, nmarks(%rip)
	movslq	%r14d, %r14
	movq	%r14, %r13
	salq	$4, %r13
	movq	%r13, %rax
	subq	%r14, %rax
	salq	$4, %rax
	movq	%rax, %rsi
	leaq	marks(%rip), %r15
	leaq	(%rax,%r15), %r12
	movl	$30, %ecx
	movl	$0, %eax
	movq	%r12, %rdi
	rep stosq
	movl	%ebx, (%r15,%rsi)
	movq	%rsi, 32(%rsp)
	leaq	4(%r15,%rsi), %r10
	movq	%r10, 24(%rsp)
	movq	8(%rsp), %rcx
	movl	(%rcx), %edi
	movl	%edi, 44(%rsp)
	shrl	$29, %edi
	call	cps_tlp_header_dw@PLT
	movl	20(%rsp), %edi
	cmpl	%eax, %edi
	cmovle	%edi, %eax
	pxor	%xmm0, %xmm0
	movq	24(%rsp), %r10
	movups	%xmm0, (%r10)
	movl	%eax, 24(%rsp)
	movslq	%eax, %rdx
	salq	$2, %rdx
	movq	8(%rsp), %rsi
	movq	%r10, %rdi
	call	memcpy@PLT
	movq	%r13, %rcx
	subq	%r14, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	movl	24(%rsp), %edx
	movl	%edx, 20(%r15,%rax)
	movq	%rcx, %rax
	salq	$4, %rax
	movl	%ebp, 24(%r15,%rax)
	movq	%rcx, %rax
	salq	$4, %rax
	movl	16(%rsp), %ecx
	movl	%ecx, 28(%r15,%rax)
	movq	%r13, %rax
	subq	%r14, %rax
	salq	$4, %rax
	movl	40(%rsp), %ecx
	movl	%ecx, 32(%r15,%rax)
	movq	%r13, %rax
	subq	%r14, %rax
	salq	$4, %rax
	movl	112(%rsp), %edx
	movl	%edx, 36(%r15,%rax)
	movq	cm@GOTPCREL(%rip), %rbp
	movl	32816(%rbp), %ecx
	leal	1(%rcx), %eax
	movl	%eax, 32816(%rbp)
	subq	%r14, %r13
	salq	$4, %r13
	movl	%eax, 48(%r15,%r13)
	movq	32(%rsp), %rax
	leaq	76(%r15,%rax), %rdx
	movl	$160, %ecx
	movl	20(%rsp), %esi
	movq	8(%rsp), %rdi
	call	cps_tlp_format@PLT
	cmpl	$0, 33552(%rbp)
	jle	.L82
	movl	$0, %r15d
	jmp	.L90
.L83:
	movl	16(%rsp), %ecx
	movl	%ebp, %edx
	movl	%ebx, %esi
	leaq	.LC1(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
.L82:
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
.L94:
	.cfi_restore_state
	movl	$256, %esi
	leaq	.LC2(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
	jmp	.L82
.L88:
	addq	$24, %rbp
	cmpq	%r14, %rbp
	je	.L87
.L89:
	cmpl	%ebx, %r13d
	jne	.L88
	movl	76(%rbp), %edx
	movq	80(%rbp), %rsi
	movq	%r12, %rdi
	call	same_header
	testl	%eax, %eax
	je	.L88
	movq	cm@GOTPCREL(%rip), %rax
	movq	46440(%rax), %rsi
	movq	%r12, %rdi
	call	apply
	jmp	.L82
.L87:
	addl	$1, %r15d
	movq	cm@GOTPCREL(%rip), %rax
	cmpl	%r15d, 33552(%rax)
	jle	.L82
.L90:
	movl	%r15d, %edi
	call	cm_exp_at@PLT
	movl	64(%rax), %edx
	testl	%edx, %edx
	jle	.L87
	movl	8(%rax), %r13d
	movq	%rax, %rbp
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	leaq	(%rax,%rdx,8), %r14
	jmp	.L89
	.cfi_endproc
.LFE32:
	.size	cm_err_mark, .-cm_err_mark
	.globl	cm_err_rx_marked
	.type	cm_err_rx_marked, @function
cm_err_rx_marked:
.LFB33:
	.cfi_startproc
	movl	nmarks(%rip), %eax
	testl	%eax, %eax
	jle	.L99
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
	movl	%edi, %r12d
	movq	%rsi, %r13
	movl	%edx, %r14d
	leaq	marks(%rip), %rbx
	cltq
	movq	%rax, %rbp
	salq	$4, %rbp
	subq	%rax, %rbp
	salq	$4, %rbp
	addq	%rbx, %rbp
	jmp	.L98
.L97:
	addq	$240, %rbx
	cmpq	%rbp, %rbx
	je	.L106
.L98:
	movq	%rbx, %rdi
	cmpl	$0, 40(%rbx)
	jne	.L97
	cmpl	%r12d, (%rbx)
	jne	.L97
	movl	%r14d, %edx
	movq	%r13, %rsi
	call	same_header
	testl	%eax, %eax
	je	.L97
	movl	$1, %eax
	jmp	.L95
.L106:
	movl	$0, %eax
.L95:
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
.L99:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE33:
	.size	cm_err_rx_marked, .-cm_err_rx_marked
	.globl	cm_err_rx_apply
	.type	cm_err_rx_apply, @function
cm_err_rx_apply:
.LFB34:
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
	movq	%rcx, 8(%rsp)
	movl	nmarks(%rip), %eax
	testl	%eax, %eax
	jle	.L107
	movl	%edi, %r13d
	movq	%rsi, %r14
	movl	%edx, %r15d
	leaq	marks(%rip), %rbx
	cltq
	movq	%rax, %rbp
	salq	$4, %rbp
	subq	%rax, %rbp
	salq	$4, %rbp
	addq	%rbx, %rbp
	jmp	.L110
.L109:
	addq	$240, %rbx
	cmpq	%rbp, %rbx
	je	.L107
.L110:
	cmpl	$0, 40(%rbx)
	jne	.L109
	cmpl	%r13d, (%rbx)
	jne	.L109
	movl	%r15d, %edx
	movq	%r14, %rsi
	movq	%rbx, %rdi
	call	same_header
	testl	%eax, %eax
	je	.L109
	movq	8(%rsp), %rsi
	movq	%rbx, %rdi
	call	apply
.L107:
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
.LFE34:
	.size	cm_err_rx_apply, .-cm_err_rx_apply
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC3:
	.string	", without EP"
.LC4:
	.string	""
	.section	.rodata.str1.8
	.align 8
.LC5:
	.string	"cycle %lld: TLP [%s] with a parity error left port %d as good data%s"
	.text
	.globl	cm_err_tx
	.type	cm_err_tx, @function
cm_err_tx:
.LFB35:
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
	movl	%edi, 12(%rsp)
	movq	%r8, (%rsp)
	cmpl	$0, nmarks(%rip)
	jle	.L113
	movq	%rsi, %r13
	movl	%edx, %r14d
	movl	%ecx, %r15d
	leaq	marks(%rip), %rbx
	movl	$0, %ebp
	jmp	.L119
.L116:
	leaq	.LC4(%rip), %r8
	cmpl	$1, 28(%rbx)
	je	.L124
.L118:
	movl	$1, 64(%r12)
	leaq	76(%rbx), %rdx
	movl	12(%rsp), %ecx
	movq	(%rsp), %rsi
	leaq	.LC5(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
.L117:
	cmpl	$0, 44(%r12)
	je	.L125
.L115:
	addl	$1, %ebp
	addq	$240, %rbx
	cmpl	%ebp, nmarks(%rip)
	jle	.L113
.L119:
	movq	%rbx, %r12
	cmpl	$0, 40(%rbx)
	je	.L115
	movl	%r14d, %edx
	movq	%r13, %rsi
	movq	%rbx, %rdi
	call	same_header
	testl	%eax, %eax
	je	.L115
	testl	%r15d, %r15d
	je	.L116
	movl	$1, 72(%rbx)
	jmp	.L117
.L124:
	testl	$16384, 0(%r13)
	je	.L121
	movl	$1, 68(%rbx)
	jmp	.L117
.L121:
	leaq	.LC3(%rip), %r8
	jmp	.L118
.L125:
	movl	48(%r12), %edi
	movq	(%rsp), %rsi
	call	cm_journal_close@PLT
	jmp	.L115
.L113:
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
.LFE35:
	.size	cm_err_tx, .-cm_err_tx
	.section	.rodata.str1.8
	.align 8
.LC6:
	.string	"parity mark: the TLP [%s] from port %d never arrived"
	.align 8
.LC7:
	.string	"TLP [%s] with a payload parity error in its first beat did not leave poisoned"
	.align 8
.LC8:
	.string	"TLP [%s] with a payload parity error in a later beat left good"
	.text
	.globl	cm_err_settle
	.type	cm_err_settle, @function
cm_err_settle:
.LFB36:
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
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdi, %r13
	call	cm_advance@PLT
	movabsq	$2305843009213693951, %rdi
	call	cm_rx_release@PLT
	cmpl	$0, nmarks(%rip)
	jle	.L126
	leaq	76+marks(%rip), %rbx
	movl	$0, %r12d
	leaq	contain(%rip), %r15
	movabsq	$2305843009213693951, %r14
	jmp	.L133
.L136:
	movl	-76(%rbx), %edx
	movq	%rbx, %rsi
	leaq	.LC6(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
	movl	$1, -32(%rbx)
	jmp	.L128
.L137:
	cmpl	$0, -8(%rbx)
	jne	.L128
	movq	%rbx, %rsi
	leaq	.LC7(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
	jmp	.L130
.L138:
	cmpl	$0, -12(%rbp)
	je	.L128
	movq	%rbp, %rsi
	leaq	.LC8(%rip), %rdi
	movl	$0, %eax
	call	cm_error@PLT
	jmp	.L131
.L132:
	movq	%r13, %rsi
	call	contain_credits
.L128:
	addl	$1, %r12d
	addq	$240, %rbx
	cmpl	%r12d, nmarks(%rip)
	jle	.L126
.L133:
	movq	%rbx, %rbp
	cmpl	$0, -32(%rbx)
	jne	.L128
	cmpl	$0, -36(%rbx)
	je	.L136
	movl	$1, -32(%rbx)
	movl	-28(%rbx), %edi
	movq	%r13, %rsi
	call	cm_journal_close@PLT
	cmpl	$1, -48(%rbx)
	je	.L137
.L130:
	cmpl	$2, -48(%rbp)
	je	.L138
.L131:
	cmpl	$0, -48(%rbp)
	jne	.L128
	movl	-76(%rbp), %edi
	movslq	%edi, %rax
	leaq	(%rax,%rax,2), %rax
	cmpq	%r14, 8(%r15,%rax,8)
	jne	.L132
	movslq	%edi, %rax
	leaq	(%rax,%rax,2), %rcx
	leaq	contain(%rip), %rdx
	movabsq	$2305843009213693951, %rax
	cmpq	%rax, 16(%rdx,%rcx,8)
	jne	.L132
	leaq	contain(%rip), %rax
	movq	%r13, 8(%rax,%rcx,8)
	jmp	.L132
.L126:
	addq	$8, %rsp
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
.LFE36:
	.size	cm_err_settle, .-cm_err_settle
	.globl	cm_err_outcome
	.type	cm_err_outcome, @function
cm_err_outcome:
.LFB37:
	.cfi_startproc
	movl	nmarks(%rip), %edx
	testl	%edx, %edx
	je	.L141
	subl	$1, %edx
	movslq	%edx, %rax
	movq	%rax, %rcx
	salq	$4, %rcx
	subq	%rax, %rcx
	salq	$4, %rcx
	movl	$1, %eax
	leaq	marks(%rip), %rsi
	cmpl	$0, 64(%rsi,%rcx)
	jne	.L139
	movslq	%edx, %rax
	movq	%rax, %rcx
	salq	$4, %rcx
	subq	%rax, %rcx
	salq	$4, %rcx
	movl	$2, %eax
	cmpl	$0, 68(%rsi,%rcx)
	jne	.L139
	movl	72(%rsi,%rcx), %eax
	negl	%eax
	sbbl	%eax, %eax
	andl	$3, %eax
	ret
.L141:
	movl	$-1, %eax
.L139:
	ret
	.cfi_endproc
.LFE37:
	.size	cm_err_outcome, .-cm_err_outcome
	.local	contain
	.comm	contain,192,32
	.local	nmarks
	.comm	nmarks,4,4
	.local	marks
	.comm	marks,61440,32
	.ident	"GCC: (Debian 12.4.0-5) 12.4.0"
	.section	.note.GNU-stack,"",@progbits
