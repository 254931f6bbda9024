// arrays unit sources, in dependency order
