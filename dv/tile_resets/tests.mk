# Chip reset and soft link reset of one port in mid-traffic, on the 2 x 2 tile
