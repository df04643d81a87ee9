# Tile time tests: counter wrap, time markers and SYNC_BASE, on the 2 x 2 tile
