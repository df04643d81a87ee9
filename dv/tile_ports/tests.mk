# Port test modes and error counters under injected bit flips, on the 2 x 2 tile
