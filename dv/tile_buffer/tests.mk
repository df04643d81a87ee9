# Full hit buffer, buffer runs and stale epochs, on the 2 x 2 tile
