# Macro placement of the macros unit
# The macros stand in two columns along the left and right edges with their pins (on the left edge
# of each macro in R0) facing the core, so the wide buses run straight to the logic in the middle.

# The database keeps the brackets of generate blocks escaped in instance names
proc place {name x y orientation} {
  set escaped [string map {[ {\[} ] {\]}} $name]
  place_macro -macro_name $escaped -location [list $x $y] -orientation $orientation
}

# Port buffers, left
place {u_deep.g_bank[0].u_bank.g_macro_256x256.u_macro} 8 8 MY
place {u_deep.g_bank[1].u_bank.g_macro_256x256.u_macro} 8 96 MY
place {u_shallow.g_bank[0].u_bank.g_macro_64x256.u_macro} 8 184 MY

# Port buffer and register files, right
place {u_shallow.g_bank[1].u_bank.g_macro_64x256.u_macro} 198 184 R0
for {set row 0} {$row < 4} {incr row} {
  place "u_list.g_macro.g_row\[$row\].g_column\[0\].g_long.u_macro" 222 [expr {10 + 40 * $row}] R0
}
for {set column 0} {$column < 4} {incr column} {
  place "u_beats.g_macro.g_row\[0\].g_column\[$column\].g_short.u_macro" \
    [expr {120 + 22 * $column}] 10 R0
}
