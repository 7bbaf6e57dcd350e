# SHELL PINS
# The shell's own logic lies in the channels beside the encoder and above
# it, so its ports keep to the middle of the top and bottom edges, where
# the wires to that logic stay short. Left to itself the placer spread
# them over the whole bottom edge and onto the sides, behind the decoders.
#
# The clock port stands on the bottom edge in the channel left of the
# encoder, because the encoder's clock pin faces that channel and the
# decoders' clock pins lie on their own bottom edges. The placer had put it
# in the top right corner, about 880 um from the farthest clock pin, and
# every input of the shell then paid for the longer tree in hold buffers.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {double([$die xMax]) / $dbu}]

set decoders {}
set encoders {}
foreach inst [$block getInsts] {
  switch [[$inst getMaster] getName] {
    sm_bch_dec { lappend decoders $inst }
    sm_bch_enc { lappend encoders $inst }
  }
}
if { [llength $decoders] != 2 || [llength $encoders] != 1 } {
  error "shell pins: expected 2 decoders and 1 encoder, found [llength $decoders] and [llength $encoders]"
}
set decoders [lsort -command {apply {{a b} {
  expr {[[$a getBBox] xMin] - [[$b getBBox] xMin]}
}}} $decoders]
lassign $decoders left right
set encoder [lindex $encoders 0]

# Edges of the middle region in microns
set middle_begin [expr {double([[$left getBBox] xMax]) / $dbu}]
set middle_end [expr {double([[$right getBBox] xMin]) / $dbu}]
set encoder_begin [expr {double([[$encoder getBBox] xMin]) / $dbu}]
set middle [expr {($middle_begin + $middle_end) / 2}]

# CLOCK PORT
set clock_x [expr {($middle_begin + $encoder_begin) / 2}]
set_io_pin_constraint -pin_names clk \
  -region [format "bottom:%.3f-%.3f" [expr {$clock_x - 2}] [expr {$clock_x + 2}]]

# SIGNAL PORTS
# The top edge is open 160 um each side of the middle, room for about
# 3,300 pins, and the bottom edge is open between the decoders.
set top_reach 160
exclude_io_pin_region \
  -region left:* \
  -region right:* \
  -region [format "top:0-%.3f" [expr {$middle - $top_reach}]] \
  -region [format "top:%.3f-%.3f" [expr {$middle + $top_reach}] $die_width] \
  -region [format "bottom:0-%.3f" $middle_begin] \
  -region [format "bottom:%.3f-%.3f" $middle_end $die_width]
