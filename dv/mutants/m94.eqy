[gold]
read_slang gold/rtl/tdy_crc16.sv --top tdy_crc16
prep -top tdy_crc16

[gate]
read_slang rtl/tdy_crc16.sv --top tdy_crc16
prep -top tdy_crc16

[strategy sat]
use sat
depth 5

[collect *]
group *
