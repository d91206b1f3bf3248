# Rows stop short of the macros, to leave room for the wires to their pins
cut_rows -halo_width_x 10 -halo_width_y 10
