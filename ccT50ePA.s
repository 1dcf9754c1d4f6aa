	.file	"cps_tlp.c"
	.text
	.globl	cps_tlp_clear
	.type	cps_tlp_clear, @function
cps_tlp_clear:
.LFB11:
	.cfi_startproc
	movq	%rdi, %rcx
	movq	$0, (%rdi)
	movq	$0, 112(%rdi)
	leaq	8(%rdi), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	addl	$120, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	ret
	.cfi_endproc
.LFE11:
	.size	cps_tlp_clear, .-cps_tlp_clear
	.globl	cps_tlp_header_dw
	.type	cps_tlp_header_dw, @function
cps_tlp_header_dw:
.LFB12:
	.cfi_startproc
	andl	$1, %edi
	leal	3(%rdi), %eax
	ret
	.cfi_endproc
.LFE12:
	.size	cps_tlp_header_dw, .-cps_tlp_header_dw
	.globl	cps_tlp_kind
	.type	cps_tlp_kind, @function
cps_tlp_kind:
.LFB13:
	.cfi_startproc
	movl	%edi, %ecx
	andl	$1, %ecx
	movl	%edi, %eax
	andl	$4, %eax
	jne	.L18
	movl	%esi, %edx
	andl	$24, %edx
	cmpl	$16, %edx
	je	.L29
	andl	$2, %edi
	cmpl	$14, %esi
	ja	.L3
	movl	%esi, %esi
	leaq	.L8(%rip), %r8
	movslq	(%r8,%rsi,4), %rdx
	addq	%r8, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L8:
	.long	.L17-.L8
	.long	.L16-.L8
	.long	.L15-.L8
	.long	.L3-.L8
	.long	.L14-.L8
	.long	.L13-.L8
	.long	.L3-.L8
	.long	.L3-.L8
	.long	.L3-.L8
	.long	.L3-.L8
	.long	.L12-.L8
	.long	.L11-.L8
	.long	.L10-.L8
	.long	.L9-.L8
	.long	.L7-.L8
	.text
.L29:
	andl	$7, %esi
	cmpl	$5, %esi
	ja	.L3
	testl	%ecx, %ecx
	movl	$10, %edx
	cmovne	%edx, %eax
	ret
.L17:
	cmpl	$1, %edi
	sbbl	%eax, %eax
	andl	$-2, %eax
	addl	$3, %eax
	ret
.L16:
	testl	%edi, %edi
	sete	%al
	movzbl	%al, %eax
	addl	%eax, %eax
	ret
.L15:
	cmpl	$1, %edi
	movl	$4, %edx
	sbbl	$-1, %edx
	testl	%ecx, %ecx
	cmove	%edx, %eax
	ret
.L14:
	cmpl	$1, %edi
	movl	$6, %edx
	sbbl	$-1, %edx
	testl	%ecx, %ecx
	cmove	%edx, %eax
	ret
.L13:
	cmpl	$1, %edi
	movl	$8, %edx
	sbbl	$-1, %edx
	testl	%ecx, %ecx
	cmove	%edx, %eax
	ret
.L12:
	testl	%ecx, %ecx
	movl	$11, %edx
	cmove	%edx, %eax
	ret
.L11:
	testl	%ecx, %ecx
	movl	$12, %edx
	cmove	%edx, %eax
	ret
.L10:
	negl	%edi
	sbbl	%eax, %eax
	andl	$13, %eax
	ret
.L9:
	negl	%edi
	sbbl	%eax, %eax
	andl	$14, %eax
	ret
.L7:
	negl	%edi
	sbbl	%eax, %eax
	andl	$15, %eax
	ret
.L18:
	movl	$16, %eax
.L3:
	ret
	.cfi_endproc
.LFE13:
	.size	cps_tlp_kind, .-cps_tlp_kind
	.globl	cps_tlp_has_data
	.type	cps_tlp_has_data, @function
cps_tlp_has_data:
.LFB14:
	.cfi_startproc
	movl	(%rdi), %eax
	andl	$6, %eax
	cmpl	$2, %eax
	sete	%al
	movzbl	%al, %eax
	ret
	.cfi_endproc
.LFE14:
	.size	cps_tlp_has_data, .-cps_tlp_has_data
	.globl	cps_tlp_length_dw
	.type	cps_tlp_length_dw, @function
cps_tlp_length_dw:
.LFB15:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	call	cps_tlp_has_data@PLT
	testl	%eax, %eax
	je	.L31
	movl	36(%rbx), %eax
	testl	%eax, %eax
	movl	$1024, %edx
	cmove	%edx, %eax
.L31:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE15:
	.size	cps_tlp_length_dw, .-cps_tlp_length_dw
	.globl	cps_tlp_total_dw
	.type	cps_tlp_total_dw, @function
cps_tlp_total_dw:
.LFB16:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	(%rdi), %edi
	call	cps_tlp_header_dw@PLT
	movl	%eax, %ebx
	movq	%rbp, %rdi
	call	cps_tlp_length_dw@PLT
	movl	%eax, %edx
	cmpl	$0, 24(%rbp)
	setne	%al
	movzbl	%al, %eax
	addl	%edx, %ebx
	addl	%ebx, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE16:
	.size	cps_tlp_total_dw, .-cps_tlp_total_dw
	.globl	cps_tlp_data_credits
	.type	cps_tlp_data_credits, @function
cps_tlp_data_credits:
.LFB17:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	cps_tlp_length_dw@PLT
	leal	6(%rax), %edx
	addl	$3, %eax
	cmovs	%edx, %eax
	sarl	$2, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE17:
	.size	cps_tlp_data_credits, .-cps_tlp_data_credits
	.globl	cps_tlp_class
	.type	cps_tlp_class, @function
cps_tlp_class:
.LFB18:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	4(%rdi), %esi
	movl	(%rdi), %edi
	call	cps_tlp_kind@PLT
	cmpl	$15, %eax
	ja	.L41
	movl	%eax, %ecx
	movl	$1, %eax
	salq	%cl, %rax
	movl	$1, %ed