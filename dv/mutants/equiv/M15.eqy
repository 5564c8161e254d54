[gold]
read_slang -D SYNTHESIS -Wno-index-oob gold/rtl/common/msf_pkg.sv gold/rtl/common/msf_secded_pkg.sv gold/rtl/common/msf_secded_dec.sv --top msf_secded_dec
prep -top msf_secded_dec

[gate]
read_slang -D SYNTHESIS -Wno-index-oob gate/rtl/common/msf_pkg.sv gate/rtl/common/msf_secded_pkg.sv gate/rtl/common/msf_secded_dec.sv --top msf_secded_dec
prep -top msf_secded_dec

[strategy sat]
use sat
depth 1
