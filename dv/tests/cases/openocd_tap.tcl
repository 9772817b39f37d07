# OpenOCD session against the ground top's TAP over remote_bitbang.
# The harness sets cpn_port and cpn_idcode with -c before this file.

adapter driver remote_bitbang
remote_bitbang host 127.0.0.1
remote_bitbang port $cpn_port

jtag newtap cpn tap -irlen 4 -ircapture 0x1 -irmask 0xf -expected-id $cpn_idcode
init

# Read IDCODE
irscan cpn.tap 0x1
echo "CPN IDCODE 0x[drscan cpn.tap 32 0]"

# Read register ID through REG_ACCESS: request at Update-DR, result at the next capture
irscan cpn.tap 0x8
drscan cpn.tap 46 0x200000000000
runtest 16
echo "CPN REG_ACCESS 0x[drscan cpn.tap 46 0]"

# Write CTRL with RESP_T = 9, then read it back
drscan cpn.tap 46 0x300400000090
runtest 16
echo "CPN REG_WRITE 0x[drscan cpn.tap 46 0]"
drscan cpn.tap 46 0x200400000000
runtest 16
echo "CPN REG_CTRL 0x[drscan cpn.tap 46 0]"

shutdown
