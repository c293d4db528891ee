# Register files of the trellis store

# The pins of a 128x64 register file sit on M4 at its left edge. Where an M3 or M5 track
# crosses them, the router reaches them past the pin and leaves spacing faults against the
# file's own shapes, so every file is turned with its pins to the left, placed with its pin
# edge at x = 0.120 modulo 0.144 um, clear of both track grids, and its pins on M4 tracks.

# Place the survivor banks along the bottom edge
place_macro -macro_name {g_survivors\[0\].u_survivors.g_macro.g_row\[0\].g_col\[0\].g_rf128x64.u_macro} -location {5.016 3.000} -orientation MX
place_macro -macro_name {g_survivors\[0\].u_survivors.g_macro.g_row\[1\].g_col\[0\].g_rf128x64.u_macro} -location {23.448 3.000} -orientation MX
place_macro -macro_name {g_survivors\[0\].u_survivors.g_macro.g_row\[2\].g_col\[0\].g_rf128x64.u_macro} -location {41.880 3.000} -orientation MX
place_macro -macro_name {g_survivors\[0\].u_survivors.g_macro.g_row\[3\].g_col\[0\].g_rf128x64.u_macro} -location {60.312 3.000} -orientation MX
place_macro -macro_name {g_survivors\[1\].u_survivors.g_macro.g_row\[0\].g_col\[0\].g_rf128x64.u_macro} -location {78.744 3.000} -orientation MX
place_macro -macro_name {g_survivors\[1\].u_survivors.g_macro.g_row\[1\].g_col\[0\].g_rf128x64.u_macro} -location {97.176 3.000} -orientation MX

# Place the rest of the survivor banks and the level buffer along the top edge
place_macro -macro_name {g_survivors\[1\].u_survivors.g_macro.g_row\[2\].g_col\[0\].g_rf128x64.u_macro} -location {5.016 80.136} -orientation MX
place_macro -macro_name {g_survivors\[1\].u_survivors.g_macro.g_row\[3\].g_col\[0\].g_rf128x64.u_macro} -location {23.448 80.136} -orientation MX
place_macro -macro_name {u_levels.g_macro.g_row\[0\].g_col\[0\].g_rf128x64.u_macro} -location {41.880 80.136} -orientation MX
place_macro -macro_name {u_levels.g_macro.g_row\[0\].g_col\[1\].g_rf128x64.u_macro} -location {60.312 80.136} -orientation MX
place_macro -macro_name {u_levels.g_macro.g_row\[0\].g_col\[2\].g_rf128x64.u_macro} -location {78.744 80.136} -orientation MX
place_macro -macro_name {u_levels.g_macro.g_row\[0\].g_col\[3\].g_rf128x64.u_macro} -location {97.176 80.136} -orientation MX
