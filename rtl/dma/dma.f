// dma unit sources, paths relative to the repository root
