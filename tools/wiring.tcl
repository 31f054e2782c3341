read_db $::env(PNR_ODB)
set faults [check_wiring]

set channel [open $::env(PNR_WIRING_OUT) w]
puts $channel $faults
close $channel
