# IDCODE, BYPASS and a BIST run over REG_ACCESS, reported as "uvl KEY VALUE"

init

proc report {key value} {
  echo [format "uvl %s 0x%08x" $key $value]
}

proc hex {text} {
  return [scan $text %x]
}

# One REG_ACCESS scan: shifts {WRITE, ADDR, WDATA} in and returns the capture
# as {RDATA FLAGS}, FLAGS holding ERROR, BUSY and OVERRUN in bits 0 to 2
proc reg_scan {write addr wdata} {
  set fields [drscan uvl.tap 32 $wdata 12 $addr 1 $write]
  return [list [hex [lindex $fields 0]] [hex [lindex $fields 1]]]
}

# An access and its answer {RDATA ERROR}, polling BUSY with reads of ID
proc reg_access {write addr wdata} {
  reg_scan $write $addr $wdata
  for {set poll 0} {$poll < 100} {incr poll} {
    runtest 2
    set answer [reg_scan 0 0 0]
    set flags [lindex $answer 1]
    if {!($flags & 2)} {
      return [list [lindex $answer 0] [expr {$flags & 1}]]
    }
  }
  error "REG_ACCESS stayed BUSY"
}

proc reg_read {addr} {
  set answer [reg_access 0 $addr 0]
  if {[lindex $answer 1]} {
    error [format "read of 0x%03x refused" $addr]
  }
  return [lindex $answer 0]
}

# IDCODE and BYPASS
irscan uvl.tap 0x01
report idcode [hex [drscan uvl.tap 32 0]]
irscan uvl.tap 0x1f
report bypass [hex [drscan uvl.tap 8 0xa5]]

# trst_n, then OpenOCD's own chain examination reads IDCODE again
jtag arp_init-reset

# The run, configured and started from the TAP alone
irscan uvl.tap 0x10
report id [reg_read 0x000]
set refused 0
foreach {addr value} [env UVL_WRITES] {
  incr refused [lindex [reg_access 1 $addr $value] 1]
}
report config $refused
report start [lindex [reg_access 1 0x008 1] 1]

set ended 0
for {set poll 0} {$poll < 2000} {incr poll} {
  set result [reg_read 0x040]
  set status [reg_read 0x00c]
  if {($result & 7) != 7 && !($status & 4)} {
    set ended 1
    break
  }
  runtest 50
}
if {!$ended} {
  error "run did not end"
}

report result $result
report status $status
report cause [reg_read 0x044]
report class_lo [reg_read 0x048]
report sig_lo [reg_read 0x054]
report sig_hi [reg_read 0x058]
shutdown
