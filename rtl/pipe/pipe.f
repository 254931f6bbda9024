// pipe unit sources, in dependency order
