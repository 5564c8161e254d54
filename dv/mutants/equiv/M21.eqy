[gold]
read_slang -D SYNTHESIS gold/rtl/common/msf_pkg.sv gold/rtl/regs/msf_regs.sv --top msf_regs
prep -top msf_regs

[gate]
read_slang -D SYNTHESIS gate/rtl/common/msf_pkg.sv gate/rtl/regs/msf_regs.sv --top msf_regs
prep -top msf_regs

[match *]
nodefault
gold-match *_i
gold-match *_o
gold-match *_q

[strategy sat]
use sat
depth 2
