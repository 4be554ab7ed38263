// paths are relative to the repository root
