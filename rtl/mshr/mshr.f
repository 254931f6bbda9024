// mshr unit sources, in dependency order
