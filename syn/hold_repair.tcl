# Hold repair again, with room for more buffers. A unit with wide input buses (the data buffer
# takes 5,881 hold endpoints from its ports) reaches the flow's buffer limit of 20% of cells.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
