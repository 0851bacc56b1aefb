reset_config trst_only
jtag newtap tj tap -irlen 4 -ircapture 0x1 -irmask 0xf -expected-id 0x1544a001
init

proc tj_number {text} {
  regsub {^0x} $text {} text
  scan $text %x value
  return $value
}

# REGACC
# Bits [3:0] control (GO, WRITE), [19:4] address, [51:20] data.
proc tj_regacc_scan {control addr data} {
  set out [drscan tj.tap 4 $control 16 $addr 32 $data]
  return [list [tj_number [lindex $out 0]] [tj_number [lindex $out 1]] [tj_number [lindex $out 2]]]
}

# Returns {error data}, or {timeout 0} when the access never finishes.
proc tj_access {write addr data} {
  irscan tj.tap 0x8
  set go [expr {$write ? 3 : 1}]
  set started 0
  for {set n 0} {$n < 200} {incr n} {
    set seen [tj_regacc_scan $go $addr $data]
    if {([lindex $seen 0] & 1) == 0} {
      set started 1
      break
    }
  }
  if {!$started} {
    return [list timeout 0]
  }
  for {set n 0} {$n < 400} {incr n} {
    set seen [tj_regacc_scan 0 0 0]
    set control [lindex $seen 0]
    if {($control & 3) == 2 && [lindex $seen 1] == $addr} {
      return [list [expr {($control >> 2) & 1}] [lindex $seen 2]]
    }
  }
  return [list timeout 0]
}

proc tj_read {addr} {
  set answer [tj_access 0 $addr 0]
  echo [format "tj read 0x%04x 0x%08x error %s" $addr [lindex $answer 1] [lindex $answer 0]]
  return [lindex $answer 1]
}

proc tj_write {addr data} {
  set answer [tj_access 1 $addr $data]
  echo [format "tj write 0x%04x 0x%08x error %s" $addr $data [lindex $answer 0]]
}

# NETWORK
# Fields from tdo: SIB 0, segment 0 when open, SIB 1, and so on. A segment is 32 bits of
# ENABLE, 16 bits of status and STALE.
proc tj_net_scan {open_now open_next mask} {
  global tj_clusters
  set fields {}
  for {set c 0} {$c < $tj_clusters} {incr c} {
    lappend fields 1 [expr {$c == $open_next ? 1 : 0}]
    if {$c == $open_now} {
      lappend fields 32 $mask 16 0 1 0
    }
  }
  return [drscan tj.tap {*}$fields]
}

# Writes the mask through the open SIB, then scans until the segment is fresh and prints it.
# The capture of the writing scan comes before its own write, so it is not used.
proc tj_segment {sib mask} {
  tj_net_scan $sib $sib $mask
  set stale 1
  for {set n 0} {$n < 100 && $stale} {incr n} {
    runtest 24
    set out [tj_net_scan $sib $sib $mask]
    set enable [tj_number [lindex $out [expr {$sib + 1}]]]
    set status [tj_number [lindex $out [expr {$sib + 2}]]]
    set stale [tj_number [lindex $out [expr {$sib + 3}]]]
    set sib_bit [tj_number [lindex $out $sib]]
  }
  echo [format "tj segment %d enable 0x%08x status 0x%04x stale %d sib %d" $sib $enable $status $stale $sib_bit]
}

# IDENTIFICATION
irscan tj.tap 0x1
echo [format "tj idcode 0x%08x" [tj_number [drscan tj.tap 32 0]]]

# REGISTERS
tj_read 0x0000
tj_write 0x001c [expr {$tj_budget ^ 0x5a5a}]
tj_read 0x001c
tj_write 0x001c $tj_budget
tj_read 0x001c
for {set c 0} {$c < $tj_clusters} {incr c} {
  tj_write [expr {0x0200 + 4 * $c}] [lindex $tj_enable $c]
  tj_read [expr {0x0200 + 4 * $c}]
}

# RUN
tj_write 0x0008 $tj_start
set status 0
for {set n 0} {$n < $tj_polls} {incr n} {
  set status [lindex [tj_access 0 0x000c 0] 1]
  if {($status & 3) == 2} {
    break
  }
}
echo [format "tj status 0x%08x polls %d" $status $n]
for {set c 0} {$c < $tj_clusters} {incr c} {
  for {set m 0} {$m < $tj_mems} {incr m} {
    tj_read [expr {0x1000 + 4 * (32 * $c + $m)}]
  }
}

# NETWORK
# Open one SIB with its mask written back, then write a new mask through it.
irscan tj.tap 0x9
tj_net_scan -1 $tj_sib 0
tj_segment $tj_sib [lindex $tj_enable $tj_sib]
tj_segment $tj_sib $tj_net_mask
tj_net_scan $tj_sib -1 $tj_net_mask
tj_read [expr {0x0200 + 4 * $tj_sib}]

# TRST, then the chain examined again
adapter assert trst
adapter deassert trst
jtag arp_init
irscan tj.tap 0x1
echo [format "tj idcode_trst 0x%08x" [tj_number [drscan tj.tap 32 0]]]
echo "tj end"
shutdown
