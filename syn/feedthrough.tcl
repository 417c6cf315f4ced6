# One buffer on every net from an input port that also reaches an output port, after port buffering.
# Hold repair only resizes and buffers after cells, so a port-to-port wire keeps the hold miss
# that the port delays of syn/abj.sdc give it. The buffer gives repair a cell to grow.
set block [ord::get_db_block]
set buffered 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set inputs 0
  set outputs 0
  foreach bterm [$net getBTerms] {
    switch -- [$bterm getIoType] {
      INPUT {incr inputs}
      OUTPUT {incr outputs}
    }
  }
  if {$inputs == 1 && $outputs > 0} {
    insert_buffer -net [$net getName] -buffer_cell BUFx2_ASAP7_75t_R \
      -buffer_name feedthrough -net_name feedthrough
    incr buffered
  }
}
puts "feed-through nets buffered: $buffered"
