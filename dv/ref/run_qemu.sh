#!/bin/sh
# Run a test program in QEMU and write its reference commit log
# usage: run_qemu.sh [--fp] PROGRAM.elf OUTPUT.commits
set -eu

# With --fp the log and the commit log also carry the FP registers
log_items=cpu,int,exec,nochain,in_asm
convert_options=
if [ "${1:-}" = "--fp" ]; then
    log_items=cpu,fpu,int,exec,nochain,in_asm
    convert_options=--fp
    shift
fi

elf=$1
commits=$2
here=$(dirname "$0")
stem=${commits%.commits}
log=$stem.qemu.log

QEMU=${QEMU:-qemu-system-riscv64}
QEMU_TIMEOUT=${QEMU_TIMEOUT:-60}

# Closest QEMU model of the core: RV64GC, Zicsr, Zifencei, S and U, Sv39 only, 16 PMP entries
cpu=rv64i,m=true,a=true,c=true,f=true,d=true,v=false,h=false
cpu=$cpu,zicsr=true,zifencei=true,zicntr=true,zihpm=true,zmmul=false
cpu=$cpu,s=true,u=true,mmu=true,sv39=true,sv48=false,sv57=false,pmp=true,svadu=true
cpu=$cpu,sstc=false,smstateen=false,zicbom=false,zicboz=false,zicbop=false

status=0
timeout "$QEMU_TIMEOUT" "$QEMU" -machine virt -cpu "$cpu" -m 128M -bios none \
    -kernel "$elf" -display none -monitor none -serial "file:$stem.uart" \
    -accel tcg,one-insn-per-tb=on -d "$log_items" -D "$log" || status=$?

if [ "$status" -ne 0 ]; then
    if [ "$status" -eq 124 ]; then
        echo "$elf: QEMU timed out after $QEMU_TIMEOUT s" >&2
    else
        echo "$elf: QEMU exited with $status (fail code from the test finisher)" >&2
    fi
    exit 1
fi

python3 "$here/qemu2commits.py" --elf "$elf" --expect-pass $convert_options -o "$commits.tmp" "$log"
mv "$commits.tmp" "$commits"
[ -n "${KEEP_QEMU_LOG:-}" ] || rm -f "$log"
